// =============================================================================
// nwl_ram_sp.sv : One-port synchronous RAM wrapper
// =============================================================================

module nwl_ram_sp
  import nwl_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int WIDTH = 384,
    localparam int ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Arrays above RAM_FLOP_MAX_BITS are tiled from fakeram7_64x28. For the
  // 432-bit stored microcode word it takes 16 macros of 87.8 um2, against 21
  // of fakeram7_64x21 (61.7 um2) and 18 of fakeram7_64x25 (78.7 um2). The
  // narrow macro has the least bare area, but with the 2 um placement halo
  // on every side its 21 tiles need 3,036 um2 against 2,981 um2 here. A deep
  // array would fit a deeper macro better, which needs its own model.
  //
  // Read data is valid only in the cycle after a read. It is undefined after
  // a cycle without a read and after a write, because the macro's Liberty
  // file states neither case.
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 28;
  localparam int MACRO_ADDR_BITS = 6;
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
    // Simulation gives the read data the same validity as the macro
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
`ifndef SYNTHESIS
      if (!i_en || i_we) begin
        o_rdata <= 'x;
      end
`endif
    end

  end else begin : g_macro
    // =========================================================================
    // Macro tiles
    // =========================================================================
    logic [           ROWS-1:0]                 row_en;
    logic [       ROW_BITS-1:0]                 addr_row;
    logic [MACRO_ADDR_BITS-1:0]                 macro_addr;
    logic [     TILE_WIDTH-1:0]                 macro_wdata;
    logic [           ROWS-1:0][TILE_WIDTH-1:0] row_rdata;

    if (ROWS > 1) begin : g_addr_row
      assign addr_row = ROW_BITS'(32'(i_addr) >> MACRO_ADDR_BITS);
    end else begin : g_addr_one_row
      assign addr_row = '0;
    end

    assign macro_addr  = MACRO_ADDR_BITS'(i_addr[LOW_BITS-1:0]);
    assign macro_wdata = TILE_WIDTH'(i_wdata);

    always_comb begin
      for (int row = 0; row < ROWS; row++) begin
        row_en[row] = i_en && (addr_row == ROW_BITS'(row));
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_64x28 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en[row]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read data, row picked by the address of the last access
    if (ROWS > 1) begin : g_rows
      logic [ROW_BITS-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          rd_row_r <= addr_row;
        end
      end

      assign o_rdata = row_rdata[rd_row_r][WIDTH-1:0];
    end else begin : g_one_row
      assign o_rdata = row_rdata[0][WIDTH-1:0];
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

  // Flips one stored bit; used only by testbenches for error injection.
  function automatic void backdoor_flip(input int addr, input int bit_index);
    if (USE_MACRO) begin
      flip_addr_q.push_back(addr);
      flip_bit_q.push_back(bit_index);
      flip_count++;
    end else begin
      mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
    end
  endfunction

  function automatic logic [WIDTH-1:0] backdoor_read(input int addr);
    return mem_r[addr];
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
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
