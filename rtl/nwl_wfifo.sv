// =============================================================================
// nwl_wfifo.sv : Banked window FIFO, four writes and two reads
// =============================================================================

module nwl_wfifo
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     [WFIFO_BANKS-1:0] i_wr_valid,
    input nwl_win_t [WFIFO_BANKS-1:0] i_wr_win,

    output logic     [1:0] o_rd_valid,
    output nwl_win_t [1:0] o_rd_win,

    output logic [           2:0]      o_drop_count,
    output logic [BANK_COUNT-1:0][2:0] o_drop_dec
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int READ_LANES = 2;
  localparam int PTR_BITS = $clog2(WFIFO_SLOTS);
  localparam int COUNT_BITS = $clog2(WFIFO_DEPTH + 1);
  localparam int BANK_BITS = $clog2(WFIFO_BANKS);
  localparam int ROW_COUNT = WFIFO_SLOTS / WFIFO_BANKS;
  localparam int ROW_BITS = $clog2(ROW_COUNT);
  localparam int LANE_BITS = $clog2(WFIFO_BANKS + 1);
  localparam int CARRY_BITS = GAP_BITS + LANE_BITS;
  localparam int ENTRY_BITS = $bits(nwl_win_t);
  localparam int DROP_BITS = 3;
  localparam int KEEP_OPTIONS = WFIFO_BANKS + 1;

  // The read bank select of a lane drives a four-way multiplexer on every
  // entry bit, so it is held in one copy per slice of the entry to bound its
  // fanout. The copies are kept apart in synthesis, which would merge them.
  localparam int SELECT_SLICE_BITS = 64;
  localparam int SELECT_COPIES = (ENTRY_BITS + SELECT_SLICE_BITS - 1) / SELECT_SLICE_BITS;
  localparam int SLICED_BITS = SELECT_COPIES * SELECT_SLICE_BITS;

  // ===========================================================================
  // State
  // ===========================================================================
  logic [    PTR_BITS-1:0]                wr_ptr_r;
  logic [    PTR_BITS-1:0]                wr_ptr_nxt;
  logic [    PTR_BITS-1:0]                rd_ptr_r;
  logic [    PTR_BITS-1:0]                rd_ptr_nxt;
  logic [  COUNT_BITS-1:0]                count_r;
  logic [  COUNT_BITS-1:0]                count_nxt;
  logic [    GAP_BITS-1:0]                carry_r;
  logic [    GAP_BITS-1:0]                carry_nxt;
  logic [  READ_LANES-1:0]                rd_valid_r;
  logic [  READ_LANES-1:0]                rd_valid_nxt;
  logic [  READ_LANES-1:0][BANK_BITS-1:0] rd_bank_nxt;

  // ===========================================================================
  // Pop and keep counts
  // ===========================================================================
  logic [  COUNT_BITS-1:0]                pop_count;
  logic [  COUNT_BITS-1:0]                free_count;
  logic [   LANE_BITS-1:0]                write_count;
  logic [ WFIFO_BANKS-1:0]                keep;
  logic [ WFIFO_BANKS-1:0]                drop;
  logic [KEEP_OPTIONS-1:0]                keep_pick;

  // Dispatch never stalls, so up to two entries leave every cycle
  always_comb begin
    pop_count = (count_r >= COUNT_BITS'(READ_LANES)) ? COUNT_BITS'(READ_LANES) : count_r;
  end

  // An entry read in this cycle leaves room for a write in this cycle
  always_comb begin
    free_count  = COUNT_BITS'(WFIFO_DEPTH) - count_r + pop_count;
    write_count = '0;
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      write_count = write_count + LANE_BITS'(i_wr_valid[lane]);
    end

    // The lanes kept are those below both write_count and free_count, and
    // free_count comes from registers
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      keep[lane] = (LANE_BITS'(lane) < write_count) & (COUNT_BITS'(lane) < free_count);
      drop[lane] = i_wr_valid[lane] & ~keep[lane];
    end
  end

  // keep is a run from lane 0, and the end of the run is the keep count. The
  // state that depends on the keep count is formed for every count and picked
  // by keep_pick, so that it does not wait for the count itself.
  always_comb begin
    logic [KEEP_OPTIONS:0] keep_bounds;
    keep_bounds = {1'b0, keep, 1'b1};
    for (int kept = 0; kept < KEEP_OPTIONS; kept++) begin
      keep_pick[kept] = keep_bounds[kept] & ~keep_bounds[kept+1];
    end
  end

  // ===========================================================================
  // Gap carry of dropped windows
  // ===========================================================================
  nwl_win_t [ WFIFO_BANKS-1:0]                 wr_win;
  logic     [ WFIFO_BANKS-1:0][  GAP_BITS-1:0] lost_gap;
  logic     [KEEP_OPTIONS-1:0][CARRY_BITS-1:0] carry_sum;
  logic     [KEEP_OPTIONS-1:0][  GAP_BITS-1:0] carry_option;

  // Kept lanes always precede dropped lanes, so only lane 0 takes the carry
  always_comb begin
    wr_win        = i_wr_win;
    wr_win[0].gap = gap_add(i_wr_win[0].gap, carry_r);
  end

  // With k lanes kept, the lanes from k up are dropped. Each sum is one
  // expression of the lane terms, so that synthesis can build it as one
  // adder tree.
  always_comb begin
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      lost_gap[lane] = i_wr_valid[lane] ? i_wr_win[lane].gap : '0;
    end

    for (int kept = 0; kept < KEEP_OPTIONS; kept++) begin
      carry_sum[kept] = (kept == 0) ? CARRY_BITS'(carry_r) : '0;
      for (int lane = kept; lane < WFIFO_BANKS; lane++) begin
        carry_sum[kept] = carry_sum[kept] + CARRY_BITS'(lost_gap[lane])
                          + CARRY_BITS'(i_wr_valid[lane]);
      end
      if (carry_sum[kept] > CARRY_BITS'({GAP_BITS{1'b1}})) begin
        carry_option[kept] = '1;
      end else begin
        carry_option[kept] = carry_sum[kept][GAP_BITS-1:0];
      end
    end
  end

  always_comb begin
    carry_nxt = '0;
    for (int kept = 0; kept < KEEP_OPTIONS; kept++) begin
      carry_nxt = carry_nxt | ({GAP_BITS{keep_pick[kept]}} & carry_option[kept]);
    end
  end

  // ===========================================================================
  // Drop report
  // ===========================================================================
  logic [ DROP_BITS-1:0]                drop_count_nxt;
  logic [BANK_COUNT-1:0][DROP_BITS-1:0] drop_dec_nxt;
  logic [ DROP_BITS-1:0]                drop_count_r;
  logic [BANK_COUNT-1:0][DROP_BITS-1:0] drop_dec_r;

  always_comb begin
    drop_count_nxt = '0;
    drop_dec_nxt   = '0;
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      if (drop[lane]) begin
        drop_count_nxt = drop_count_nxt + DROP_BITS'(1);
        drop_dec_nxt[i_wr_win[lane].epoch[0]] = drop_dec_nxt[i_wr_win[lane].epoch[0]]
                                                + DROP_BITS'(1);
      end
    end
  end

  // Registered, so that no path runs from the write lanes to an output.
  // nwl_rx adds them to the decode events of the same beat at its ports.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r <= '0;
      drop_dec_r   <= '0;
    end else begin
      drop_count_r <= drop_count_nxt;
      drop_dec_r   <= drop_dec_nxt;
    end
  end

  assign o_drop_count = drop_count_r;
  assign o_drop_dec   = drop_dec_r;

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  logic     [WFIFO_BANKS-1:0]                 bank_wr_en;
  logic     [WFIFO_BANKS-1:0][  ROW_BITS-1:0] bank_wr_row;
  nwl_win_t [WFIFO_BANKS-1:0]                 bank_wr_data;
  logic     [WFIFO_BANKS-1:0]                 bank_rd_en;
  logic     [WFIFO_BANKS-1:0][  ROW_BITS-1:0] bank_rd_row;
  logic     [WFIFO_BANKS-1:0][ENTRY_BITS-1:0] bank_rd_data;

  // Entry index mod 4 picks the bank, so four writes and two reads never collide.
  // A bank below the pointer's bank holds the next row.
  //
  // The banks have WFIFO_SLOTS places, twice the depth, so a write never lands
  // on the place read in the same cycle. The macro read of a word written at
  // the same clock edge is undefined. The extra rows cost no macro, because
  // the 32-word register file already holds them.
  always_comb begin
    for (int bank = 0; bank < WFIFO_BANKS; bank++) begin
      logic [BANK_BITS-1:0] wr_lane;
      logic [BANK_BITS-1:0] rd_lane;

      wr_lane = BANK_BITS'(bank) - wr_ptr_r[BANK_BITS-1:0];
      bank_wr_en[bank] = keep[wr_lane];
      bank_wr_row[bank]  = wr_ptr_r[PTR_BITS-1:BANK_BITS]
                           + ROW_BITS'(BANK_BITS'(bank) < wr_ptr_r[BANK_BITS-1:0]);
      bank_wr_data[bank] = wr_win[wr_lane];

      rd_lane = BANK_BITS'(bank) - rd_ptr_r[BANK_BITS-1:0];
      bank_rd_en[bank] = (COUNT_BITS'(rd_lane) < pop_count);
      bank_rd_row[bank]  = rd_ptr_r[PTR_BITS-1:BANK_BITS]
                           + ROW_BITS'(BANK_BITS'(bank) < rd_ptr_r[BANK_BITS-1:0]);
    end
  end

  for (genvar bank = 0; bank < WFIFO_BANKS; bank++) begin : g_bank
    nwl_ram_tp #(
        .DEPTH(ROW_COUNT),
        .WIDTH(ENTRY_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[bank]),
        .i_wr_addr(bank_wr_row[bank]),
        .i_wr_data(bank_wr_data[bank]),
        .i_rd_en  (bank_rd_en[bank]),
        .i_rd_addr(bank_rd_row[bank]),
        .o_rd_data(bank_rd_data[bank])
    );
  end

  // ===========================================================================
  // Pointers and occupancy
  // ===========================================================================
  always_comb begin
    wr_ptr_nxt = '0;
    count_nxt  = '0;
    for (int kept = 0; kept < KEEP_OPTIONS; kept++) begin
      wr_ptr_nxt = wr_ptr_nxt | ({PTR_BITS{keep_pick[kept]}} & (wr_ptr_r + PTR_BITS'(kept)));
      count_nxt  = count_nxt
                   | ({COUNT_BITS{keep_pick[kept]}} & (count_r - pop_count + COUNT_BITS'(kept)));
    end
    rd_ptr_nxt = rd_ptr_r + PTR_BITS'(pop_count);
    for (int lane = 0; lane < READ_LANES; lane++) begin
      rd_valid_nxt[lane] = (COUNT_BITS'(lane) < pop_count);
      rd_bank_nxt[lane]  = rd_ptr_r[BANK_BITS-1:0] + BANK_BITS'(lane);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      count_r    <= '0;
      carry_r    <= '0;
      rd_valid_r <= '0;
    end else begin
      wr_ptr_r   <= wr_ptr_nxt;
      rd_ptr_r   <= rd_ptr_nxt;
      count_r    <= count_nxt;
      carry_r    <= carry_nxt;
      rd_valid_r <= rd_valid_nxt;
    end
  end

  // ===========================================================================
  // Read select copies
  // ===========================================================================
  logic [READ_LANES-1:0][SELECT_COPIES-1:0][BANK_BITS-1:0] rd_select_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_select_r <= '0;
    end else begin
      for (int lane = 0; lane < READ_LANES; lane++) begin
        for (int copy = 0; copy < SELECT_COPIES; copy++) begin
          rd_select_r[lane][copy] <= rd_bank_nxt[lane];
        end
      end
    end
  end

  // ===========================================================================
  // Read lanes
  // ===========================================================================
  logic [WFIFO_BANKS-1:0][SLICED_BITS-1:0] bank_rd_slices;
  logic [ READ_LANES-1:0][SLICED_BITS-1:0] rd_slices;

  // Each slice is picked by its own select copy
  always_comb begin
    for (int bank = 0; bank < WFIFO_BANKS; bank++) begin
      bank_rd_slices[bank] = SLICED_BITS'(bank_rd_data[bank]);
    end
    for (int lane = 0; lane < READ_LANES; lane++) begin
      for (int copy = 0; copy < SELECT_COPIES; copy++) begin
        rd_slices[lane][copy*SELECT_SLICE_BITS+:SELECT_SLICE_BITS] =
            bank_rd_slices[rd_select_r[lane][copy]][copy*SELECT_SLICE_BITS+:SELECT_SLICE_BITS];
      end
      o_rd_valid[lane] = rd_valid_r[lane];
      o_rd_win[lane]   = nwl_win_t'(rd_slices[lane][ENTRY_BITS-1:0]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [SEQ_BITS-1:0] last_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_seq_r <= '1;
    end else if (o_rd_valid[1]) begin
      last_seq_r <= o_rd_win[1].seq;
    end else if (o_rd_valid[0]) begin
      last_seq_r <= o_rd_win[0].seq;
    end
  end

  function automatic logic seq_follows(input logic [SEQ_BITS-1:0] prev_seq,
                                       input logic [SEQ_BITS-1:0] seq,
                                       input logic [GAP_BITS-1:0] gap);
    logic [SEQ_BITS-1:0] step;
    step = seq - prev_seq - SEQ_BITS'(1);
    if (gap == '1) begin
      return step >= SEQ_BITS'(gap);
    end
    return step == SEQ_BITS'(gap);
  endfunction

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_BITS'(WFIFO_DEPTH));

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == '0) |-> (bank_rd_en == '0));

  a_pop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      bank_rd_en
  ) == int'(pop_count));

  a_keep_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((keep + 1'b1) & keep) == '0);

  a_keep_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      keep
  ) == ((int'(write_count) < int'(free_count)) ? int'(write_count) : int'(free_count)));

  a_keep_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(keep_pick));

  a_wr_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_wr_valid + 1'b1) & i_wr_valid) == '0);

  for (genvar bank = 0; bank < WFIFO_BANKS; bank++) begin : g_bank_check
    a_bank_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_wr_en[bank] && bank_rd_en[bank]) |-> (bank_wr_row[bank] != bank_rd_row[bank]));
  end

  for (genvar lane = 0; lane < READ_LANES; lane++) begin : g_select_check
    for (genvar copy = 1; copy < SELECT_COPIES; copy++) begin : g_copy
      a_select_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_select_r[lane][copy] == rd_select_r[lane][0]);
    end
  end

  a_rd_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid[1] |-> o_rd_valid[0]);

  a_rd_seq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid[0] |-> seq_follows(
      last_seq_r, o_rd_win[0].seq, o_rd_win[0].gap
  ));

  a_rd_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid[1] |-> seq_follows(
      o_rd_win[0].seq, o_rd_win[1].seq, o_rd_win[1].gap
  ));
`endif

endmodule
