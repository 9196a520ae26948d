// =============================================================================
// nwl_ram_tp.sv : One-read one-write synchronous RAM wrapper
// =============================================================================

module nwl_ram_tp
  import nwl_pkg::*;
#(
    parameter int DEPTH = 8,
    parameter int WIDTH = 64,
    localparam int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_wr_en,
    input  logic [ADDR_BITS-1:0] i_wr_addr,
    input  logic [    WIDTH-1:0] i_wr_data,
    input  logic                 i_rd_en,
    input  logic [ADDR_BITS-1:0] i_rd_addr,
    output logic [    WIDTH-1:0] o_rd_data
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Arrays above RAM_FLOP_MAX_BITS are tiled from fakeregfile_32x46, the 1R1W
  // macro with the least area for the window and result FIFO banks.
  //
  // Read data is valid only in the cycle after a read. It is undefined after
  // a cycle without a read and for a read of the address written in the same
  // cycle, because the macro's Liberty file states neither case. A user must
  // capture the word or read it again.
  localparam int MACRO_DEPTH = 32;
  localparam int MACRO_WIDTH = 46;
  localparam int MACRO_ADDR_BITS = 5;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int TILE_WIDTH = COLS * MACRO_WIDTH;
  localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int LOW_BITS = (ADDR_BITS < MACRO_ADDR_BITS) ? ADDR_BITS : MACRO_ADDR_BITS;

  localparam bit USE_MACRO = ram_use_macro(DEPTH, WIDTH);

  // Stored words, a view of the macro contents in simulation
  logic [WIDTH-1:0] mem_r[DEPTH];

  if (!USE_MACRO) begin : g_flop
    // =========================================================================
    // Flop array
    // =========================================================================
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // Simulation gives the read data the same validity as the macro
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
`ifndef SYNTHESIS
      if (!i_rd_en || (i_wr_en && (i_wr_addr == i_rd_addr))) begin
        o_rd_data <= 'x;
      end
`endif
    end

  end else begin : g_macro
    // =========================================================================
    // Macro tiles
    // =========================================================================
    logic [           ROWS-1:0]                 row_wr_en;
    logic [           ROWS-1:0]                 row_rd_en;
    logic [       ROW_BITS-1:0]                 wr_row;
    logic [       ROW_BITS-1:0]                 rd_row;
    logic [MACRO_ADDR_BITS-1:0]                 macro_wr_addr;
    logic [MACRO_ADDR_BITS-1:0]                 macro_rd_addr;
    logic [     TILE_WIDTH-1:0]                 macro_wr_data;
    logic [           ROWS-1:0][TILE_WIDTH-1:0] row_rd_data;

    if (ROWS > 1) begin : g_addr_row
      assign wr_row = ROW_BITS'(32'(i_wr_addr) >> MACRO_ADDR_BITS);
      assign rd_row = ROW_BITS'(32'(i_rd_addr) >> MACRO_ADDR_BITS);
    end else begin : g_addr_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign macro_wr_addr = MACRO_ADDR_BITS'(i_wr_addr[LOW_BITS-1:0]);
    assign macro_rd_addr = MACRO_ADDR_BITS'(i_rd_addr[LOW_BITS-1:0]);
    assign macro_wr_data = TILE_WIDTH'(i_wr_data);

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        row_wr_en[row] = i_wr_en && (wr_row == ROW_BITS'(row));
        row_rd_en[row] = i_rd_en && (rd_row == ROW_BITS'(row));
      end
    end

    // Mask tied high, every write covers the whole word
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_32x46 u_macro (
            .wclk     (i_clk),
            .wen_in   (row_wr_en[row]),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rclk     (i_clk),
            .ren_in   (row_rd_en[row]),
            .raddr_in (macro_rd_addr),
            .rdata_out(row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read data, row picked by the address of the last read
    if (ROWS > 1) begin : g_rows
      logic [ROW_BITS-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rd_data = row_rd_data[rd_row_r][WIDTH-1:0];
    end else begin : g_one_row
      assign o_rd_data = row_rd_data[0][WIDTH-1:0];
    end

`ifndef SYNTHESIS
    // =========================================================================
    // Simulation view of the stored words
    // =========================================================================
    wire [TILE_WIDTH-1:0] word_view[ROWS*MACRO_DEPTH];

    for (genvar row = 0; row < ROWS; row++) begin : g_view_row
      for (genvar col = 0; col < COLS; col++) begin : g_view_col
        for (genvar word = 0; word < MACRO_DEPTH; word++) begin : g_view_word
          assign word_view[row*MACRO_DEPTH+word][col*MACRO_WIDTH+:MACRO_WIDTH] =
              g_row[row].g_col[col].u_macro.mem_r[word];
        end
      end
    end

    always_comb begin
      for (int addr = 0; addr < DEPTH; addr++) begin
        mem_r[addr] = word_view[addr][WIDTH-1:0];
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Test backdoor
  // ===========================================================================
  // A flip of a macro bit lands in the model once the calling process yields,
  // because a function cannot pick a generate block by a run-time index.
  int flip_addr_q[$];
  int flip_bit_q [$];
  int flip_count;

  function automatic void backdoor_flip(input int addr, input int bit_index);
    if (USE_MACRO) begin
      flip_addr_q.push_back(addr);
      flip_bit_q.push_back(bit_index);
      flip_count++;
    end else begin
      mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
    end
  endfunction

  if (USE_MACRO) begin : g_flip
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        int flip_next;

        always @(flip_count) begin
          while (flip_next < flip_count) begin
            if (flip_addr_q[flip_next] >= row * MACRO_DEPTH
                && flip_addr_q[flip_next] < (row + 1) * MACRO_DEPTH
                && flip_bit_q[flip_next] >= col * MACRO_WIDTH
                && flip_bit_q[flip_next] < (col + 1) * MACRO_WIDTH) begin
              g_macro.g_row[row].g_col[col].u_macro.backdoor_flip(
                  flip_addr_q[flip_next] - row * MACRO_DEPTH,
                  flip_bit_q[flip_next] - col * MACRO_WIDTH);
            end
            flip_next++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_wr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_rd_range :
  assert property (@(posedge i_clk) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
`endif

endmodule
