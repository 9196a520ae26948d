// =============================================================================
// fv_nwl_wfifo.sv : Formal harness for the window FIFO
// =============================================================================

module fv_nwl_wfifo
  import nwl_pkg::*, fv_nwl_pkg::*;
#(
    parameter int ORD_BITS = $clog2(WFIFO_DEPTH) + 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic     [WFIFO_BANKS-1:0] i_wr_valid,
    input nwl_win_t [WFIFO_BANKS-1:0] i_wr_win,
    input logic     [   ORD_BITS-1:0] i_track
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEPTH = WFIFO_DEPTH;
  localparam int LANES = WFIFO_BANKS;
  localparam int READ_LANES = 2;
  localparam int PTR_BITS = $clog2(WFIFO_SLOTS);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int BANK_BITS = $clog2(WFIFO_BANKS);
  localparam int LANE_BITS = $clog2(LANES + 1);
  localparam int DROP_BITS = 3;
  localparam int DATA_SEEN = 8;
  localparam int SELECT_COPIES = ($bits(nwl_win_t) + 63) / 64;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic     [READ_LANES-1:0]                rd_valid;
  nwl_win_t [READ_LANES-1:0]                rd_win;
  logic     [ DROP_BITS-1:0]                drop_count;
  logic     [BANK_COUNT-1:0][DROP_BITS-1:0] drop_dec;

  nwl_wfifo u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_wr_valid),
      .i_wr_win    (i_wr_win),
      .o_rd_valid  (rd_valid),
      .o_rd_win    (rd_win),
      .o_drop_count(drop_count),
      .o_drop_dec  (drop_dec)
  );

  // ===========================================================================
  // Compare mask
  // ===========================================================================
  // Window bits above the first byte are left out of every compare, so the
  // RAM bits that hold them drop out of the model.
  function automatic nwl_win_t visible(input nwl_win_t win);
    nwl_win_t result;
    result = win;
    result.data[WIN_BITS-1:DATA_SEEN] = '0;
    return result;
  endfunction

  // ===========================================================================
  // Reference occupancy and entry numbering
  // ===========================================================================
  logic [COUNT_BITS-1:0] ref_count_r;
  logic [COUNT_BITS-1:0] ref_pop_r;
  logic [ LANE_BITS-1:0] ref_kept;
  logic [  ORD_BITS-1:0] wr_ord_r;
  logic [  ORD_BITS-1:0] pop_ord_r;
  logic [  ORD_BITS-1:0] rd_ord_r;
  logic [READ_LANES-1:0] ref_rd_valid;

  fv_nwl_wfifo_ref #(
      .ORD_BITS(ORD_BITS)
  ) u_ref (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_count   (ref_count_r),
      .o_pop_r   (ref_pop_r),
      .o_kept    (ref_kept),
      .o_wr_ord  (wr_ord_r),
      .o_pop_ord (pop_ord_r),
      .o_rd_ord  (rd_ord_r)
  );

  // ===========================================================================
  // Reference drop and carry
  // ===========================================================================
  logic     [  GAP_BITS-1:0]                ref_carry_r;
  logic     [  GAP_BITS-1:0]                ref_carry_nxt;
  logic     [     LANES-1:0]                ref_keep;
  nwl_win_t [     LANES-1:0]                ref_win;
  logic     [ DROP_BITS-1:0]                ref_drop_count;
  logic     [BANK_COUNT-1:0][DROP_BITS-1:0] ref_drop_dec;
  logic     [ DROP_BITS-1:0]                ref_drop_count_r;
  logic     [BANK_COUNT-1:0][DROP_BITS-1:0] ref_drop_dec_r;
  logic     [  GAP_BITS-1:0]                carry;

  // Oldest lanes first
  always_comb begin
    carry = ref_carry_r;
    ref_drop_count = '0;
    ref_drop_dec = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ref_win[lane]  = i_wr_win[lane];
      ref_keep[lane] = 1'b0;
      if (i_wr_valid[lane]) begin
        if (LANE_BITS'(lane) < ref_kept) begin
          ref_keep[lane]    = 1'b1;
          ref_win[lane].gap = gap_sum(i_wr_win[lane].gap, carry, 2'd0);
          carry             = '0;
        end else begin
          carry = gap_sum(carry, i_wr_win[lane].gap, 2'd1);
          ref_drop_count = ref_drop_count + DROP_BITS'(1);
          ref_drop_dec[i_wr_win[lane].epoch[0]] = ref_drop_dec[i_wr_win[lane].epoch[0]]
                                                + DROP_BITS'(1);
        end
      end
    end
    ref_carry_nxt = carry;
  end

  // The drop report of a write shows in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_carry_r      <= '0;
      ref_drop_count_r <= '0;
      ref_drop_dec_r   <= '0;
    end else begin
      ref_carry_r      <= ref_carry_nxt;
      ref_drop_count_r <= ref_drop_count;
      ref_drop_dec_r   <= ref_drop_dec;
    end
  end

  always_comb begin
    for (int lane = 0; lane < READ_LANES; lane++) begin
      ref_rd_valid[lane] = COUNT_BITS'(lane) < ref_pop_r;
    end
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================
  // One entry number, chosen freely and held, is followed from its write to
  // its read lane. Its expected value is the window as written, with the gap
  // carried in from earlier drops.
  nwl_win_t                          track_win_r;
  logic                              track_carried_r;
  logic     [          ORD_BITS-1:0] track_stored;
  logic     [          ORD_BITS-1:0] track_shown;
  logic                              track_in_ram;
  logic     [PTR_BITS-BANK_BITS-1:0] track_row;
  nwl_win_t [             LANES-1:0] ram_word;
  logic                              ram_match;
  logic     [        READ_LANES-1:0] rd_match;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rst_n && ref_keep[lane] && (wr_ord_r + ORD_BITS'(lane) == i_track)) begin
        track_win_r     <= visible(ref_win[lane]);
        track_carried_r <= ref_win[lane].gap != i_wr_win[lane].gap;
      end
    end
  end

  assign track_stored = i_track - pop_ord_r;
  assign track_shown = i_track - rd_ord_r;
  assign track_in_ram = track_stored < ORD_BITS'(ref_count_r);

  assign track_row = i_track[PTR_BITS-1:BANK_BITS];

  for (genvar bank = 0; bank < WFIFO_BANKS; bank++) begin : g_row
    assign ram_word[bank] = nwl_win_t'(u_dut.g_bank[bank].u_ram.mem_r[track_row]);
  end

  always_comb begin
    ram_match = visible(ram_word[i_track[BANK_BITS-1:0]]) == track_win_r;
    for (int lane = 0; lane < READ_LANES; lane++) begin
      rd_match[lane] = visible(rd_win[lane]) == track_win_r;
    end
  end

  // ===========================================================================
  // Design state named for the checks
  // ===========================================================================
  logic [COUNT_BITS-1:0]                dut_count;
  logic [  PTR_BITS-1:0]                dut_wr_ptr;
  logic [  PTR_BITS-1:0]                dut_rd_ptr;
  logic [  GAP_BITS-1:0]                dut_carry;
  logic [READ_LANES-1:0]                dut_rd_valid;
  logic [READ_LANES-1:0][BANK_BITS-1:0] dut_rd_bank;
  logic [READ_LANES-1:0][BANK_BITS-1:0] ref_rd_bank;
  logic [READ_LANES-1:0]                dut_rd_copies;

  assign dut_count    = u_dut.count_r;
  assign dut_wr_ptr   = u_dut.wr_ptr_r;
  assign dut_rd_ptr   = u_dut.rd_ptr_r;
  assign dut_carry    = u_dut.carry_r;
  assign dut_rd_valid = u_dut.rd_valid_r;

  // Every select copy of a lane holds the bank of copy 0
  always_comb begin
    for (int lane = 0; lane < READ_LANES; lane++) begin
      dut_rd_bank[lane]   = u_dut.rd_select_r[lane][0];
      dut_rd_copies[lane] = 1'b1;
      for (int copy = 1; copy < SELECT_COPIES; copy++) begin
        dut_rd_copies[lane] = dut_rd_copies[lane]
                            & (u_dut.rd_select_r[lane][copy] == dut_rd_bank[lane]);
      end
      ref_rd_bank[lane] = BANK_BITS'(rd_ord_r + ORD_BITS'(lane));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic init_r;

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  // Delivery. The read lanes are registers, so they are checked in reset
  // cycles as well, apart from the power-up cycle.
  a_rd_valid :
  assert property (@(posedge i_clk) init_r || (rd_valid == ref_rd_valid));

  a_rd_lane0 :
  assert property (@(posedge i_clk) init_r || !rd_valid[0] || (track_shown != '0) || rd_match[0]);

  a_rd_lane1 :
  assert property (@(posedge i_clk) init_r || !rd_valid[1] || (track_shown != ORD_BITS'(1))
                   || rd_match[1]);

  a_drop_count :
  assert property (@(posedge i_clk) init_r || (drop_count == ref_drop_count_r));

  a_drop_dec :
  assert property (@(posedge i_clk) init_r || (drop_dec == ref_drop_dec_r));

`ifdef FORMAL
  fv_nwl_track_held #(
      .TRACK_BITS(ORD_BITS)
  ) u_track_held (
      .i_clk  (i_clk),
      .i_init (init_r),
      .i_track(i_track)
  );

  // Inputs. Writes in reset are discarded, and stamp asserts the lanes only
  // outside the power-up cycle.
  f_wr_contiguous :
  assume property (@(posedge i_clk) !i_rst_n || (((i_wr_valid + 1'b1) & i_wr_valid) == '0));

  // Occupancy
  f_count :
  assert property (@(posedge i_clk) !i_rst_n || (dut_count == ref_count_r));

  f_count_max :
  assert property (@(posedge i_clk) !i_rst_n || (dut_count <= COUNT_BITS'(DEPTH)));

  // Bookkeeping that makes the checks inductive
  f_wr_ptr :
  assert property (@(posedge i_clk) !i_rst_n || (dut_wr_ptr == wr_ord_r[PTR_BITS-1:0]));

  f_rd_ptr :
  assert property (@(posedge i_clk) !i_rst_n || (dut_rd_ptr == pop_ord_r[PTR_BITS-1:0]));

  f_carry :
  assert property (@(posedge i_clk) !i_rst_n || (dut_carry == ref_carry_r));

  f_rd_state :
  assert property (@(posedge i_clk) !i_rst_n || ((dut_rd_valid == ref_rd_valid)
                   && (!dut_rd_valid[0] || (dut_rd_bank[0] == ref_rd_bank[0]))
                   && (!dut_rd_valid[1] || (dut_rd_bank[1] == ref_rd_bank[1]))));

  f_rd_copies :
  assert property (@(posedge i_clk) !i_rst_n || (dut_rd_copies == '1));

  f_ord_span :
  assert property (@(posedge i_clk) !i_rst_n || ((wr_ord_r - pop_ord_r == ORD_BITS'(ref_count_r))
                   && (pop_ord_r - rd_ord_r == ORD_BITS'(ref_pop_r))
                   && (ref_pop_r <= COUNT_BITS'(READ_LANES))));

  f_track_ram :
  assert property (@(posedge i_clk) !i_rst_n || !track_in_ram || ram_match);

  // Reach
  c_track_lane1 :
  cover property (@(posedge i_clk) i_rst_n && rd_valid[1] && (track_shown == ORD_BITS'(1)));

  c_full_drop :
  cover property (@(posedge i_clk) i_rst_n && (drop_count == DROP_BITS'(2)));

  c_track_carried :
  cover property (@(posedge i_clk) i_rst_n && track_in_ram && track_carried_r);

  c_gap_saturated :
  cover property (@(posedge i_clk) i_rst_n && track_in_ram && track_carried_r
                  && (track_win_r.gap == GAP_MAX));

  c_reset_read :
  cover property (@(posedge i_clk) !init_r && !i_rst_n && rd_valid[1]
                  && (track_shown == ORD_BITS'(1)));

`else
  // Inputs
  a_wr_contiguous :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_wr_valid + 1'b1) & i_wr_valid) == '0);

  // Occupancy
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_count == ref_count_r);

  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_count <= COUNT_BITS'(DEPTH));

  // Bookkeeping
  a_wr_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_wr_ptr == wr_ord_r[PTR_BITS-1:0]);

  a_rd_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_rd_ptr == pop_ord_r[PTR_BITS-1:0]);

  a_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_carry == ref_carry_r);

  a_rd_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_rd_valid == ref_rd_valid);

  a_rd_bank0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dut_rd_valid[0] |-> (dut_rd_bank[0] == ref_rd_bank[0]));

  a_rd_bank1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dut_rd_valid[1] |-> (dut_rd_bank[1] == ref_rd_bank[1]));

  a_rd_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dut_rd_copies == '1);

  a_ord_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_ord_r - pop_ord_r == ORD_BITS'(ref_count_r))
    && (pop_ord_r - rd_ord_r == ORD_BITS'(ref_pop_r)));

  a_track_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_in_ram |-> ram_match);

  // Reach
  c_track_lane1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid[1] && (track_shown == ORD_BITS'(1)));

  c_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop_count == DROP_BITS'(2));

  c_track_carried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) track_in_ram && track_carried_r);

  c_gap_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    track_in_ram && track_carried_r && (track_win_r.gap == GAP_MAX));
`endif

endmodule
