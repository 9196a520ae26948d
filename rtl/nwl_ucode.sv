// =============================================================================
// nwl_ucode.sv : Microcode store of one step
// =============================================================================

module nwl_ucode
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                             i_cfg_en,
    input  logic                             i_cfg_write,
    input  logic                             i_cfg_bank,
    input  logic         [UC_INDEX_BITS-1:0] i_cfg_index,
    input  logic         [TBL_DATA_BITS-1:0] i_cfg_wdata,
    output logic         [TBL_DATA_BITS-1:0] o_cfg_rdata,
    output nwl_ecc_evt_t                     o_cfg_ecc,

    input  logic         [ENGINE_COUNT-1:0]                    i_rd_en,
    input  logic         [ENGINE_COUNT-1:0]                    i_rd_bank,
    input  logic         [ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] i_rd_index,
    output logic         [ENGINE_COUNT-1:0][      UC_BITS-1:0] o_rd_word,
    output logic         [ENGINE_COUNT-1:0]                    o_rd_ecc_uncorrectable,
    output nwl_ecc_evt_t [ENGINE_COUNT-1:0]                    o_ecc_evt
);

  // Readers of the stored words: the two engines, then the configuration
  localparam int READERS = ENGINE_COUNT + 1;
  localparam int CFG_READER = ENGINE_COUNT;

  // ===========================================================================
  // Port arbitration, configuration first
  // ===========================================================================
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    cfg_use;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    traffic_use;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    ram_en;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0]                    ram_we;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] ram_addr;
  logic [BANK_COUNT-1:0][ENGINE_COUNT-1:0][UC_STORE_BITS-1:0] ram_rdata;

  // A write updates both engine copies, a read uses the engine 0 copy
  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        cfg_use[bank][engine] = i_cfg_en && (i_cfg_bank == 1'(bank))
            && (i_cfg_write || engine == 0);
        traffic_use[bank][engine] = i_rd_en[engine] && (i_rd_bank[engine] == 1'(bank));
        ram_en[bank][engine] = cfg_use[bank][engine] || traffic_use[bank][engine];
        ram_we[bank][engine] = cfg_use[bank][engine] && i_cfg_write;
        ram_addr[bank][engine] = cfg_use[bank][engine] ? i_cfg_index : i_rd_index[engine];
      end
    end
  end

  // ===========================================================================
  // Code bits of a written word
  // ===========================================================================
  logic [UC_STORE_BITS-1:0] store_wdata;

  for (genvar chunk = 0; chunk < UC_CHUNKS; chunk++) begin : g_encode
    logic [UC_CODE_BITS-1:0] code;

    nwl_secded_enc u_enc (
        .i_data(i_cfg_wdata[chunk*UC_CHUNK_BITS+:UC_CHUNK_BITS]),
        .o_code(code)
    );

    assign store_wdata[chunk*UC_CW_BITS+:UC_CW_BITS] = {
      code, i_cfg_wdata[chunk*UC_CHUNK_BITS+:UC_CHUNK_BITS]
    };
  end

  // ===========================================================================
  // RAMs, one per bank and engine
  // ===========================================================================
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
    for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_engine
      nwl_ram_sp #(
          .DEPTH(UC_DEPTH),
          .WIDTH(UC_STORE_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[bank][engine]),
          .i_we   (ram_we[bank][engine]),
          .i_addr (ram_addr[bank][engine]),
          .i_wdata(store_wdata),
          .o_rdata(ram_rdata[bank][engine])
      );
    end
  end

  // ===========================================================================
  // Read address registers
  // ===========================================================================
  logic [ ENGINE_COUNT-1:0]                    rd_en_r1;
  logic [ ENGINE_COUNT-1:0]                    rd_bank_r1;
  logic [ ENGINE_COUNT-1:0][UC_INDEX_BITS-1:0] rd_index_r1;
  logic                                        cfg_rd_valid_r1;
  logic                                        cfg_rd_bank_r1;
  logic [UC_INDEX_BITS-1:0]                    cfg_rd_index_r1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r1        <= '0;
      cfg_rd_valid_r1 <= 1'b0;
    end else begin
      rd_en_r1        <= i_rd_en;
      cfg_rd_valid_r1 <= i_cfg_en && !i_cfg_write;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_r1      <= i_rd_bank;
    rd_index_r1     <= i_rd_index;
    cfg_rd_bank_r1  <= i_cfg_bank;
    cfg_rd_index_r1 <= i_cfg_index;
  end

  // ===========================================================================
  // Word decode, six chunks per reader
  // ===========================================================================
  logic         [READERS-1:0][UC_STORE_BITS-1:0] read_store;
  logic         [READERS-1:0][      UC_BITS-1:0] read_stored_data;
  logic         [READERS-1:0][      UC_BITS-1:0] read_data;
  logic         [READERS-1:0][    UC_CHUNKS-1:0] read_corrected;
  logic         [READERS-1:0][    UC_CHUNKS-1:0] read_uncorrectable;
  nwl_ecc_evt_t [READERS-1:0]                    read_evt;

  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      read_store[engine] = ram_rdata[rd_bank_r1[engine]][engine];
    end
    read_store[CFG_READER] = ram_rdata[cfg_rd_bank_r1][0];
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    for (genvar chunk = 0; chunk < UC_CHUNKS; chunk++) begin : g_chunk
      logic [UC_CHUNK_BITS-1:0] stored_data;
      logic [ UC_CODE_BITS-1:0] stored_code;

      assign stored_data = read_store[reader][chunk*UC_CW_BITS+:UC_CHUNK_BITS];
      assign stored_code = read_store[reader][chunk*UC_CW_BITS+UC_CHUNK_BITS+:UC_CODE_BITS];
      assign read_stored_data[reader][chunk*UC_CHUNK_BITS+:UC_CHUNK_BITS] = stored_data;

      nwl_secded_dec u_dec (
          .i_data         (stored_data),
          .i_code         (stored_code),
          .o_data         (read_data[reader][chunk*UC_CHUNK_BITS+:UC_CHUNK_BITS]),
          .o_corrected    (read_corrected[reader][chunk]),
          .o_uncorrectable(read_uncorrectable[reader][chunk])
      );
    end
  end

  // Event of each read. The chunk is the lowest uncorrectable one, else the
  // lowest corrected one.
  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      logic [UC_CHUNKS-1:0] report;
      read_evt[reader] = '0;
      read_evt[reader].uncorrectable = read_uncorrectable[reader] != '0;
      read_evt[reader].corrected     = !read_evt[reader].uncorrectable
          && (read_corrected[reader] != '0);
      report = read_evt[reader].uncorrectable ? read_uncorrectable[reader] : read_corrected[reader];
      for (int chunk = UC_CHUNKS - 1; chunk >= 0; chunk--) begin
        if (report[chunk]) begin
          read_evt[reader].chunk = UC_CHUNK_IDX_BITS'(chunk);
        end
      end
    end
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      read_evt[engine].bank  = rd_bank_r1[engine];
      read_evt[engine].index = rd_index_r1[engine];
    end
    read_evt[CFG_READER].bank  = cfg_rd_bank_r1;
    read_evt[CFG_READER].index = cfg_rd_index_r1;

    // A clean read gives no event
    for (int reader = 0; reader < READERS; reader++) begin
      if (!read_evt[reader].corrected && !read_evt[reader].uncorrectable) begin
        read_evt[reader] = '0;
      end
    end
  end

  // ===========================================================================
  // Traffic read data and events
  // ===========================================================================
  // The decoded word goes straight to the cycle 2 register of nwl_step. A
  // word with an uncorrectable error raises ECC there, and its data is not
  // used.
  nwl_ecc_evt_t [ENGINE_COUNT-1:0] ecc_evt_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_evt_r2 <= '0;
    end else begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        ecc_evt_r2[engine] <= '0;
        if (rd_en_r1[engine]) begin
          ecc_evt_r2[engine] <= read_evt[engine];
        end
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      o_rd_word[engine]              = read_data[engine];
      o_rd_ecc_uncorrectable[engine] = read_evt[engine].uncorrectable;
    end
  end

  assign o_ecc_evt = ecc_evt_r2;

  // ===========================================================================
  // Configuration read
  // ===========================================================================
  // An uncorrectable word is returned as stored, without the correction of
  // its other chunks
  logic                       cfg_rd_valid_r2;
  logic         [UC_BITS-1:0] cfg_rd_word_r2;
  nwl_ecc_evt_t               cfg_rd_evt_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rd_valid_r2 <= 1'b0;
    end else begin
      cfg_rd_valid_r2 <= cfg_rd_valid_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_rd_valid_r1) begin
      cfg_rd_evt_r2 <= read_evt[CFG_READER];
      if (read_evt[CFG_READER].uncorrectable) begin
        cfg_rd_word_r2 <= read_stored_data[CFG_READER];
      end else begin
        cfg_rd_word_r2 <= read_data[CFG_READER];
      end
    end
  end

  assign o_cfg_rdata = cfg_rd_valid_r2 ? TBL_DATA_BITS'(cfg_rd_word_r2) : '0;
  assign o_cfg_ecc   = cfg_rd_valid_r2 ? cfg_rd_evt_r2 : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Configuration only reaches banks that no packet in flight uses
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cfg_use & traffic_use) == '0);

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg_en && !i_cfg_write) |-> ##TBL_RAM_LATENCY cfg_rd_valid_r2);

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_evt_check
    a_evt_after_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ecc_evt[engine] != '0) |-> $past(
        i_rd_en[engine], 2
    ));

    a_evt_one_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_ecc_evt[engine].corrected && o_ecc_evt[engine].uncorrectable));
  end

  a_cfg_evt_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cfg_rd_valid_r2 |-> (o_cfg_ecc == '0));
`endif

endmodule
