// =============================================================================
// nwl_cover.sv : Test plan cover points bound into the design
// =============================================================================

// =============================================================================
// Segment bus, results and reset at the top level
// =============================================================================
module nwl_cover_top
  import nwl_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic        [SEG_COUNT-1:0] i_seg_valid,
    input logic        [SEG_COUNT-1:0] i_seg_start,
    input logic        [SEG_COUNT-1:0] i_seg_end,
    input logic        [          1:0] i_res_valid,
    input logic                        i_res_ready,
    input nwl_result_t [          1:0] i_res,
    input logic                        i_psel
);

  localparam logic [STEP_BITS-1:0] FIRST_STEP = '0;
  localparam logic [STEP_BITS-1:0] LAST_STEP = STEP_BITS'(STEP_COUNT - 1);

  logic [SEG_COUNT-1:0] starts;
  logic                 window_open;
  logic                 beat_continues;

  assign starts = i_seg_valid & i_seg_start;

  // Start of the beat whose window is still short of four segments at the end
  always_comb begin
    int fill;
    window_open = 1'b0;
    fill        = 0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      if (i_seg_valid[seg]) begin
        if (i_seg_start[seg]) begin
          window_open = 1'b1;
          fill        = 0;
        end
        if (window_open) begin
          fill++;
        end
        if (i_seg_end[seg]) begin
          window_open = 1'b0;
        end
      end
    end
    window_open = window_open && (fill < WIN_SEGS);
  end

  // Lowest valid segment carries no start
  always_comb begin
    logic found;
    found          = 1'b0;
    beat_continues = 1'b0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      if (i_seg_valid[seg] && !found) begin
        found          = 1'b1;
        beat_continues = !i_seg_start[seg];
      end
    end
  end

  function automatic logic exc_seen(input logic [3:0] kind, input logic [STEP_BITS-1:0] step);
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      seen |= i_res_valid[lane] && (i_res[lane].exc.kind == kind) && (i_res[lane].exc.step == step);
    end
    return seen;
  endfunction

  function automatic logic gap_seen(input logic saturated);
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      seen |= i_res_valid[lane] && (saturated ? (i_res[lane].gap == '1) : (i_res[lane].gap != '0));
    end
    return seen;
  endfunction

  // Starts, one line per point because Verilator merges the points of a
  // generate loop into one count
  c_four_starts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(starts) == MAX_STARTS);
  c_fifth_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(starts) > MAX_STARTS);
  c_start_seg0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[0]);
  c_start_seg1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[1]);
  c_start_seg2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[2]);
  c_start_seg3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[3]);
  c_start_seg4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[4]);
  c_start_seg5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[5]);
  c_start_seg6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[6]);
  c_start_seg7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starts[7]);
  c_win_straddle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_open ##1 beat_continues);

  // Exceptions raised before step 0
  c_exc_rx_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_RX_ERROR, STEP_NONE));
  c_exc_no_program :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_NO_PROGRAM, STEP_NONE));

  // Exceptions at the first step
  c_exc_unknown_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_UNKNOWN, FIRST_STEP));
  c_exc_truncated_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_TRUNCATED, FIRST_STEP));
  c_exc_window_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_WINDOW, FIRST_STEP));
  c_exc_malformed_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_MALFORMED, FIRST_STEP));
  c_exc_progress_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_NO_PROGRESS, FIRST_STEP));

  // Exceptions at the last step
  c_exc_unknown_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_UNKNOWN, LAST_STEP));
  c_exc_truncated_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_TRUNCATED, LAST_STEP));
  c_exc_window_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_WINDOW, LAST_STEP));
  c_exc_malformed_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_MALFORMED, LAST_STEP));
  c_exc_progress_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_NO_PROGRESS, LAST_STEP));
  c_exc_depth_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_DEPTH, LAST_STEP));

  // Result stream
  c_res_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid[0] && !i_res_ready);
  c_res_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gap_seen(1'b0));
  c_res_gap_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gap_seen(1'b1));

  // Reset in mid-traffic and the first cycle after it
  c_reset_traffic :
  cover property (@(posedge i_clk) (i_rst_n && (i_seg_valid != '0)) ##1 !i_rst_n);
  c_reset_first_apb :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && i_psel));
  c_reset_first_start :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && (starts != '0)));

endmodule

// =============================================================================
// Receive events
// =============================================================================
module nwl_cover_rx
  import nwl_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input nwl_rx_evt_t i_evt
);

  c_win_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.fifo_drop != '0);
  c_wait_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.wait_timeout);
  c_open_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.open_start != '0);
  c_orphan :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.orphan != '0);

endmodule

// =============================================================================
// Window FIFO backlog
// =============================================================================
module nwl_cover_wfifo
  import nwl_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [$clog2(WFIFO_DEPTH + 1)-1:0] i_count
);

  // The traffic contract allows a start deficit of 16 windows
  c_wfifo_deep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count >= 16);

endmodule

// =============================================================================
// Dispatch
// =============================================================================
module nwl_cover_disp
  import nwl_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [ENGINE_COUNT-1:0] i_ctx_valid
);

  c_engines_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_valid == '1);

endmodule

// =============================================================================
// Result FIFO
// =============================================================================
module nwl_cover_out
  import nwl_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [$clog2(RFIFO_DEPTH+1)-1:0] i_count,
    input logic [                      1:0] i_keep,
    input logic [                      1:0] i_drop,
    input logic [             GAP_BITS-1:0] i_carry
);

  c_res_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count == RFIFO_DEPTH);
  c_res_fifo_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_count != '0) ##1 (i_count == '0));
  c_res_room_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_keep[0] && i_drop[1]);
  c_res_gap_carry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_keep[0] && (i_carry != '0));

endmodule

// =============================================================================
// APB rejections and table reads
// =============================================================================
module nwl_cover_cfg
  import nwl_pkg::*;
(
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_psel,
    input logic                                             i_penable,
    input logic                                             i_pwrite,
    input logic         [          11:0]                    i_paddr,
    input logic                                             i_pready,
    input logic                                             i_pslverr,
    input nwl_tbl_req_t                                     i_tbl_req,
    input logic                                             i_parse_en,
    input logic         [ STAMP_LAG-1:0]                    i_parse_recent,
    input logic         [BANK_COUNT-1:0][INFLIGHT_BITS-1:0] i_inflight,
    input logic         [          12:0]                    i_cmd
);

  localparam logic [11:0] ADDR_CMD = 12'h070;

  // CMD fields as in the register description
  logic [              1:0] table_id;
  logic [    STEP_BITS-1:0] step;
  logic [TC_INDEX_BITS-1:0] index;

  logic                     done;
  logic                     cmd_reject;
  logic                     step_bad;
  logic                     ucode_index_bad;
  logic                     port_index_bad;
  logic                     fields_bad;
  logic                     blocked;

  assign table_id        = i_cmd[1:0];
  assign step            = i_cmd[7:4];
  assign index           = i_cmd[12:8];

  assign done            = i_psel && i_penable && i_pready;
  assign cmd_reject      = done && i_pwrite && (i_paddr[11:2] == ADDR_CMD[11:2]) && i_pslverr;

  assign step_bad        = (table_id != TBL_PORT) && (int'(step) >= STEP_COUNT);
  assign ucode_index_bad = (table_id == TBL_UCODE) && (int'(index) >= UC_DEPTH);
  assign port_index_bad  = (table_id == TBL_PORT) && (int'(index) >= PORT_COUNT);
  assign fields_bad      = (table_id == 2'd3) || step_bad || ucode_index_bad || port_index_bad;
  assign blocked         = i_parse_en || (i_parse_recent != '0) || (i_inflight != '0);

  // Unmapped addresses
  c_apb_unmapped_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && !i_pwrite && (i_paddr[11:2] != ADDR_CMD[11:2]) && i_pslverr);
  c_apb_unmapped_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && i_pwrite && (i_paddr[11:2] != ADDR_CMD[11:2]) && i_pslverr);

  // CMD refused by state, with legal fields
  c_cmd_parse_en :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cmd_reject && !fields_bad && i_parse_en);
  c_cmd_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !fields_bad && !i_parse_en && (i_parse_recent != '0));
  c_cmd_inflight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !fields_bad && !i_parse_en && (i_parse_recent == '0) && (i_inflight != '0));

  // CMD refused by one field alone, nothing else blocking
  c_cmd_table3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !blocked && (table_id == 2'd3));
  c_cmd_ucode_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !blocked && (table_id == TBL_UCODE) && step_bad && !ucode_index_bad);
  c_cmd_tcam_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !blocked && (table_id == TBL_TCAM) && step_bad);
  c_cmd_ucode_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !blocked && ucode_index_bad && !step_bad);
  c_cmd_port_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cmd_reject && !blocked && port_index_bad);

  // Microcode read at the top level
  c_ucode_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_req.valid && !i_tbl_req.write && (i_tbl_req.table_id == TBL_UCODE));

endmodule

// =============================================================================
// Bindings
// =============================================================================
// Internal signals of the units are named only here, so a renamed register is
// re-targeted in its bind statement.
bind nwl_top nwl_cover_top u_cover_top (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_seg_valid(i_seg_valid),
    .i_seg_start(i_seg_start),
    .i_seg_end  (i_seg_end),
    .i_res_valid(o_res_valid),
    .i_res_ready(i_res_ready),
    .i_res      (o_res),
    .i_psel     (i_psel)
);

bind nwl_rx nwl_cover_rx u_cover_rx (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_evt  (o_evt)
);

bind nwl_wfifo nwl_cover_wfifo u_cover_wfifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_count(count_r)
);

bind nwl_disp nwl_cover_disp u_cover_disp (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ctx_valid(o_ctx_valid)
);

bind nwl_out nwl_cover_out u_cover_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_count(count_r),
    .i_keep (keep),
    .i_drop (drop),
    .i_carry(carry_r)
);

bind nwl_cfg nwl_cover_cfg u_cover_cfg (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pready      (o_pready),
    .i_pslverr     (o_pslverr),
    .i_tbl_req     (o_tbl_req),
    .i_parse_en    (parse_en_r),
    .i_parse_recent(parse_recent_r),
    .i_inflight    (inflight_r),
    .i_cmd         (cmd_new)
);
