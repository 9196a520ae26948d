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
    input logic                        i_psel,
    input logic                        i_penable
);

  localparam logic [STEP_BITS-1:0] FIRST_STEP = '0;
  localparam logic [STEP_BITS-1:0] LAST_STEP = STEP_BITS'(STEP_COUNT - 1);
  localparam logic [STEP_BITS-1:0] MIDDLE_STEP = STEP_BITS'(STEP_COUNT / 2 - 1);
  localparam logic [TYPE_BITS-1:0] STD_ETHER = 8'h10;
  localparam logic [TYPE_BITS-1:0] STD_IPV4 = 8'h20;
  localparam logic [TYPE_BITS-1:0] STD_VXLAN = 8'h34;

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

  // Map entry of type first followed later by one of type second
  function automatic logic map_follows(input nwl_result_t res, input logic [TYPE_BITS-1:0] first,
                                       input logic [TYPE_BITS-1:0] second);
    logic found;
    logic follows;
    found   = 1'b0;
    follows = 1'b0;
    for (int entry = 0; entry < MAP_COUNT; entry++) begin
      if (entry < int'(res.map_count)) begin
        follows |= found && (res.map[entry].hdr_type == second);
        found |= res.map[entry].hdr_type == first;
      end
    end
    return follows;
  endfunction

  // Standard program: CHECKSUM on an inner IPv4 header, or a parse past one
  function automatic logic inner_ipv4_seen(input logic failed);
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      if (failed)
        seen |= i_res_valid[lane] && (i_res[lane].exc.kind == EXC_CHECKSUM) &&
            (i_res[lane].exc.hdr_type == STD_IPV4) && map_follows(i_res[lane], STD_VXLAN, STD_ETHER);
      else
        seen |= i_res_valid[lane] && (i_res[lane].exc.kind == EXC_NONE) &&
            map_follows(i_res[lane], STD_VXLAN, STD_IPV4);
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

  // Header checksum
  c_exc_checksum_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_CHECKSUM, FIRST_STEP));
  c_exc_checksum_middle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_CHECKSUM, MIDDLE_STEP));
  c_exc_checksum_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exc_seen(EXC_CHECKSUM, LAST_STEP));
  c_exc_checksum_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid == 2'b11 && i_res[0].exc.kind == EXC_CHECKSUM &&
      i_res[1].exc.kind == EXC_CHECKSUM);
  c_csum_inner_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_ipv4_seen(1'b1));
  c_csum_inner_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner_ipv4_seen(1'b0));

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

  // APB setup phase in a reset cycle, followed by another or the last one
  c_reset_setup_apb :
  cover property (@(posedge i_clk) (!i_rst_n && i_psel && !i_penable) ##1 !i_rst_n);
  c_reset_last_apb :
  cover property (@(posedge i_clk) (!i_rst_n && i_psel && !i_penable) ##1 i_rst_n);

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
    input logic                               i_clk,
    input logic                               i_rst_n,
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
  import nwl_pkg::*, nwl_tb_regs_pkg::*;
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
    input logic                                             i_active,
    input logic         [BANK_COUNT-1:0]                    i_in_use,
    input logic                                             i_check_busy,
    input logic         [BANK_COUNT-1:0][INFLIGHT_BITS-1:0] i_inflight,
    input logic         [          12:0]                    i_cmd
);

  // CMD fields as in the register description
  logic [              1:0] table_id;
  logic [    STEP_BITS-1:0] step;
  logic [TC_INDEX_BITS-1:0] index;
  logic                     bank;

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
  assign bank            = i_cmd[2];

  assign done            = i_psel && i_penable && i_pready;
  assign cmd_reject      = done && i_pwrite && (i_paddr[11:2] == REG_CMD[11:2]) && i_pslverr;

  assign step_bad        = (table_id != TBL_PORT) && (int'(step) >= STEP_COUNT);
  assign ucode_index_bad = (table_id == TBL_UCODE) && (int'(index) >= UC_DEPTH);
  assign port_index_bad  = (table_id == TBL_PORT) && (int'(index) >= PORT_COUNT);
  assign fields_bad      = (table_id == 2'd3) || step_bad || ucode_index_bad || port_index_bad;
  assign blocked         = (bank == i_active) || i_in_use[bank] || i_check_busy;

  // Unmapped addresses
  c_apb_unmapped_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && !i_pwrite && (i_paddr[11:2] != REG_CMD[11:2]) && i_pslverr);
  c_apb_unmapped_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && i_pwrite && (i_paddr[11:2] != REG_CMD[11:2]) && i_pslverr);

  // CMD refused by bank state, with legal fields
  c_cmd_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !fields_bad && (bank == i_active));
  c_cmd_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !fields_bad && (bank != i_active) && i_in_use[bank] && (i_inflight[bank] == '0));
  c_cmd_inflight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !fields_bad && (bank != i_active) && (i_inflight[bank] != '0));
  c_cmd_check_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_reject && !fields_bad && (bank != i_active) && !i_in_use[bank] && i_check_busy);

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
// Table replacement, from the ports and the APB traffic
// =============================================================================
module nwl_cover_commit
  import nwl_pkg::*, nwl_tb_regs_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [SEG_COUNT-1:0] i_seg_valid,
    input logic [SEG_COUNT-1:0] i_seg_start,
    input logic [SEG_COUNT-1:0] i_seg_end,
    input logic [          1:0] i_res_valid,
    input logic                 i_res_ready,
    input logic                 i_psel,
    input logic                 i_penable,
    input logic                 i_pwrite,
    input logic [         11:0] i_paddr,
    input logic [         31:0] i_pwdata,
    input logic [          3:0] i_pstrb,
    input logic                 i_pready,
    input logic [         31:0] i_prdata,
    input logic                 i_pslverr,
    input logic                 i_irq,
    input logic                 i_commit,
    input logic                 i_commit_done
);

  localparam int STROBE_BIT = 8;
  localparam int KW_FIRST_BIT = 259;
  localparam int KW_BITS = 18;
  localparam int AGE_BITS = 12;
  localparam logic [8:0] IRQ_TBL_ERR = 9'h001;
  localparam logic [8:0] IRQ_COMMIT_REFUSED = 9'h040;
  localparam logic [8:0] IRQ_DRAIN_DONE = 9'h080;
  localparam logic [8:0] IRQ_CHECK_DONE = 9'h100;

  // APB phases
  logic                               setup;
  logic                               access_first;
  logic                               done;
  logic [                  9:0]       word;
  logic                               local_strobe;
  logic                               strobe;
  logic                               strobe_done;
  logic                               cmd_setup;
  logic                               check_start_setup;
  logic                               status_read;
  logic                               check_read;

  // State followed from the traffic
  logic                               setup_r;
  logic                               done_prev_r;
  logic                               active_r;
  logic                               accept_watch_r;
  logic [                  1:0]       armed_r;
  logic [         AGE_BITS-1:0]       check_age_r;
  logic                               check_run_r;
  logic [                  8:0]       irq_enable_r;
  logic [   TBL_DATA_WORDS-1:0][31:0] data_r;
  logic                               copy_edge_r;
  logic                               copy_across_r;
  logic                               pending_r;

  // Context of the last strobe, judged when COMMIT_STATUS is read
  logic                               strobe_drain_r;
  logic                               strobe_check_r;
  logic [                  1:0]       strobe_action_r;

  // Context of the CMD write under way
  logic                               cmd_pin_setup_r;
  logic                               cmd_pin_access_r;
  logic                               cmd_old_r;
  logic                               cmd_drain_r;
  logic                               cmd_done_first_r;
  logic                               cmd_active_r;

  // Context of the check start and of CHECK_STATUS reads
  logic                               check_pin_setup_r;
  logic [         AGE_BITS-1:0]       read_age_r;
  logic                               ready_low_commit_r;

  logic [                  3:0]       starts_beat;
  logic                               window_pending;
  logic [TBL_DATA_WORDS*32-1:0]       entry;
  logic                               edge_write;
  logic                               across_write;

  assign setup = i_psel && !i_penable;
  assign access_first = i_psel && i_penable && setup_r;
  assign done = i_psel && i_penable && i_pready;
  assign word = i_paddr[11:2];
  assign local_strobe      = access_first && i_pwrite && (word == REG_COMMIT_CTRL[11:2]) &&
                             i_pstrb[1] && i_pwdata[STROBE_BIT];
  assign strobe = i_commit || local_strobe;
  assign strobe_done = strobe && i_commit_done;
  assign cmd_setup = setup && i_pwrite && (word == REG_CMD[11:2]);
  assign check_start_setup = setup && i_pwrite && (word == REG_CHECK_CTRL[11:2]) && i_pstrb[0] &&
                             i_pwdata[0];
  assign status_read = done && !i_pwrite && (word == REG_COMMIT_STATUS[11:2]);
  assign check_read = done && !i_pwrite && (word == REG_CHECK_STATUS[11:2]);
  assign starts_beat = 4'($countones(i_seg_valid & i_seg_start));
  assign entry = data_r;

  // Window of a start in segments 5 to 7 still open at the end of the beat
  always_comb begin
    logic open;
    int   last_start;
    open       = 1'b0;
    last_start = 0;
    for (int seg = 0; seg < SEG_COUNT; seg++) begin
      if (i_seg_valid[seg]) begin
        if (i_seg_start[seg]) begin
          open       = 1'b1;
          last_start = seg;
        end
        if (i_seg_end[seg]) open = 1'b0;
      end
    end
    window_pending = open && (last_start >= 5);
  end

  // Copy of a microcode entry written from DATA that ends at region byte 63,
  // or runs past it
  always_comb begin
    edge_write   = 1'b0;
    across_write = 1'b0;
    for (int w = 0; w < KW_COUNT; w++) begin
      logic [KW_BITS-1:0] kw;
      int                 copy_end;
      kw       = entry[KW_FIRST_BIT+KW_BITS*w+:KW_BITS];
      copy_end = int'(kw[7:2]) + int'(kw[17:14]) + 1;
      if (entry[0] && kw[0] && kw[1]) begin
        edge_write |= (copy_end == REGION_BYTES);
        across_write |= (copy_end > REGION_BYTES);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r            <= 1'b0;
      done_prev_r        <= 1'b0;
      active_r           <= 1'b0;
      accept_watch_r     <= 1'b0;
      armed_r            <= '0;
      check_age_r        <= '0;
      check_run_r        <= 1'b0;
      irq_enable_r       <= '0;
      data_r             <= '0;
      copy_edge_r        <= 1'b0;
      copy_across_r      <= 1'b0;
      pending_r          <= 1'b0;
      strobe_drain_r     <= 1'b0;
      strobe_check_r     <= 1'b0;
      strobe_action_r    <= '0;
      cmd_pin_setup_r    <= 1'b0;
      cmd_pin_access_r   <= 1'b0;
      cmd_old_r          <= 1'b0;
      cmd_drain_r        <= 1'b0;
      cmd_done_first_r   <= 1'b0;
      cmd_active_r       <= 1'b0;
      check_pin_setup_r  <= 1'b0;
      read_age_r         <= '0;
      ready_low_commit_r <= 1'b0;
    end else begin
      setup_r        <= setup;
      done_prev_r    <= i_commit_done;
      pending_r      <= window_pending;

      // Active bank: an accepted strobe drops o_commit_done in the next cycle
      accept_watch_r <= strobe_done;
      if (accept_watch_r && !i_commit_done) active_r <= !active_r;
      if (done && !i_pwrite && (word == REG_EPOCH[11:2]) && !i_pslverr) active_r <= i_prdata[8];

      // Armed action, cleared by every strobe
      if (strobe) begin
        armed_r         <= CACT_NONE;
        strobe_drain_r  <= !i_commit_done;
        strobe_check_r  <= check_run_r;
        strobe_action_r <= armed_r;
      end
      if (access_first && i_pwrite && (word == REG_COMMIT_CTRL[11:2]) && i_pstrb[0] &&
          !i_pwdata[STROBE_BIT])
        armed_r <= i_pwdata[1:0];

      // Check in progress from an accepted start
      if (check_run_r) begin
        check_age_r <= check_age_r + 1'b1;
        if (int'(check_age_r) >= CHECK_CYCLES) check_run_r <= 1'b0;
      end
      if (done && i_pwrite && (word == REG_CHECK_CTRL[11:2]) && i_pstrb[0] && i_pwdata[0] &&
          !i_pslverr) begin
        check_run_r <= 1'b1;
        check_age_r <= AGE_BITS'(1);
      end
      if (check_start_setup) check_pin_setup_r <= i_commit;
      if (setup && !i_pwrite && (word == REG_CHECK_STATUS[11:2])) read_age_r <= check_age_r;

      // Interrupt enables
      if (access_first && i_pwrite && (word == REG_IRQ_ENABLE[11:2])) begin
        if (i_pstrb[0]) irq_enable_r[7:0] <= i_pwdata[7:0];
        if (i_pstrb[1]) irq_enable_r[8] <= i_pwdata[8];
      end

      // Staging registers and the copies of accepted microcode writes
      if (access_first && i_pwrite && (word >= REG_DATA0[11:2]) &&
          (word < REG_DATA0[11:2] + TBL_DATA_WORDS)) begin
        for (int b = 0; b < 4; b++) begin
          if (i_pstrb[b]) data_r[word-REG_DATA0[11:2]][8*b+:8] <= i_pwdata[8*b+:8];
        end
      end
      if (done && i_pwrite && (word == REG_CMD[11:2]) && !i_pslverr &&
          (i_pwdata[1:0] == TBL_UCODE) && i_pwdata[3]) begin
        if (edge_write) copy_edge_r <= 1'b1;
        if (across_write) copy_across_r <= 1'b1;
      end

      // CMD write: i_commit in its setup or first access cycle, bank, drain
      if (cmd_setup) begin
        cmd_pin_setup_r  <= i_commit;
        cmd_pin_access_r <= 1'b0;
        cmd_old_r        <= (i_pwdata[2] == active_r);
        cmd_active_r     <= (i_pwdata[2] == active_r) && i_commit_done;
        cmd_drain_r      <= (i_pwdata[2] != active_r) && !i_commit_done;
        cmd_done_first_r <= (i_pwdata[2] != active_r) && i_commit_done && !done_prev_r;
      end
      if (access_first && i_pwrite && (word == REG_CMD[11:2])) cmd_pin_access_r <= i_commit;

      // Accepted strobe with ready low, until ready rises
      if (strobe_done && !i_res_ready) ready_low_commit_r <= 1'b1;
      if (i_res_ready) ready_low_commit_r <= 1'b0;
    end
  end

  function automatic logic refused_for(input logic [3:0] reason);
    return status_read && i_prdata[0] && !i_prdata[1] && (i_prdata[7:4] == reason);
  endfunction

  function automatic logic rule_read(input logic [3:0] rule);
    return check_read && i_prdata[1] && !i_prdata[2] && (i_prdata[7:4] == rule);
  endfunction

  // A rejected CMD write completes in its first access cycle
  logic cmd_done;
  logic cmd_pin_access;
  assign cmd_done       = done && i_pwrite && (word == REG_CMD[11:2]);
  assign cmd_pin_access = cmd_pin_access_r || (access_first && i_commit);

  // Accepted strobe in a beat of four starts, and after a pending window
  c_commit_four_starts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (strobe_done && (starts_beat == MAX_STARTS)) ##1 !i_commit_done);
  c_commit_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (strobe_done && pending_r && (starts_beat != '0)) ##1 !i_commit_done);

  // Strobes during a drain and during a check, outcome read back
  c_revert_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_read && i_prdata[1] && (i_prdata[3:2] == CACT_REVERT) && strobe_drain_r);
  c_commit_in_use :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(
      REASON_BANK_IN_USE
  ) && strobe_drain_r && (strobe_action_r == CACT_COMMIT));
  c_strobe_check_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(
      REASON_ACCESS_BUSY
  ) && strobe_check_r);

  // i_commit against a check start
  c_pin_check_access :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    access_first && i_commit && i_pwrite && (word == REG_CHECK_CTRL[11:2]) && i_pwdata[0] &&
    i_pready && !i_pslverr);
  c_pin_check_setup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && i_pwrite && (word == REG_CHECK_CTRL[11:2]) && i_pwdata[0] && i_pslverr &&
    check_pin_setup_r);

  // i_commit against a CMD write, to the bank left active and to the shadow
  c_cmd_setup_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_done && cmd_pin_setup_r && cmd_old_r && i_pslverr);
  c_cmd_setup_shadow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_done && cmd_pin_setup_r && !cmd_old_r && i_pslverr);
  c_cmd_access_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_done && cmd_pin_access && cmd_old_r && i_pslverr);
  c_cmd_access_shadow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_done && cmd_pin_access && !cmd_old_r && !i_pslverr);

  // i_commit and the local strobe together, accepted
  c_pin_local :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_commit && local_strobe && i_commit_done) ##1 !i_commit_done);

  // Refusals read back
  c_refuse_not_armed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(REASON_NOT_ARMED));
  c_refuse_not_checked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(REASON_NOT_CHECKED));
  c_refuse_check_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(REASON_CHECK_FAILED));
  c_refuse_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(REASON_CRC_MISMATCH));
  c_refuse_no_revert :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_for(REASON_NO_REVERT));

  // Each consistency rule named by a completed check
  c_rule_reach :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_REACH));
  c_rule_extract :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_EXTRACT));
  c_rule_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_COPY));
  c_rule_key :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_KEY));
  c_rule_opcode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_OPCODE));
  c_rule_source :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_SOURCE));
  c_rule_action :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_ACTION));

  // Region copies at byte 63 and across it, then checked
  c_copy_edge_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_read && i_prdata[1] && i_prdata[2] && copy_edge_r);
  c_copy_across_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rule_read(RULE_COPY) && copy_across_r);

  // CMD writes refused for the active and the draining bank, and accepted
  // in the first cycle of a high o_commit_done
  c_access_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cmd_done && cmd_active_r && i_pslverr);
  c_access_draining :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cmd_done && cmd_drain_r && i_pslverr);
  c_access_done_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_done && cmd_done_first_r && !i_pslverr);

  // Drain ending while results wait with ready low
  c_drain_ready_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_low_commit_r && !i_res_ready && (i_res_valid != '0) && $rose(
      i_commit_done
  ));

  // Reset in mid-drain and in mid-check, strobe in the first cycle after it
  c_reset_drain :
  cover property (@(posedge i_clk)
    (i_rst_n && !i_commit_done) ##1 (i_rst_n && !i_commit_done) ##1 !i_rst_n);
  c_reset_check :
  cover property (@(posedge i_clk) (i_rst_n && check_run_r) ##1 !i_rst_n);
  c_reset_first_strobe :
  cover property (@(posedge i_clk) !i_rst_n ##1 (i_rst_n && i_commit));

  // Interrupt line raised by each event bit alone
  c_irq_tbl_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_irq
  ) && (irq_enable_r == IRQ_TBL_ERR));
  c_irq_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_irq
  ) && (irq_enable_r == IRQ_COMMIT_REFUSED));
  c_irq_drain_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_irq
  ) && (irq_enable_r == IRQ_DRAIN_DONE));
  c_irq_check_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_irq
  ) && (irq_enable_r == IRQ_CHECK_DONE));

  // CHECK_STATUS read with its setup one cycle before and exactly at the end
  // of the check
  c_check_end_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_read && i_prdata[0] && (int'(read_age_r) == CHECK_CYCLES - 1));
  c_check_end_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    check_read && !i_prdata[0] && i_prdata[1] && (int'(read_age_r) == CHECK_CYCLES));

endmodule

// =============================================================================
// Header checksum sizes
// =============================================================================
module nwl_cover_csum
  import nwl_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_active,
    input logic                  i_csum_en,
    input logic [VALUE_BITS-1:0] i_size,
    input logic [           3:0] i_kind
);

  logic verdict;
  logic passed;
  logic odd_size;
  logic large_size;

  // The sum is judged after the range and reach checks and before DEPTH, so
  // a checked word that ends in NONE or DEPTH has passed it
  assign verdict    = i_active && i_csum_en && (i_kind inside {EXC_NONE, EXC_DEPTH, EXC_CHECKSUM});
  assign passed     = i_kind != EXC_CHECKSUM;
  assign odd_size   = i_size[0] && (i_size >= 3) && (i_size < VALUE_BITS'(REGION_BYTES));
  assign large_size = i_size > VALUE_BITS'(REGION_BYTES);

  c_csum_odd_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) verdict && odd_size && passed);
  c_csum_odd_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) verdict && odd_size && !passed);
  c_csum_large_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) verdict && large_size && !passed);

endmodule

// =============================================================================
// Strided fields and trailing zero counts
// =============================================================================
module nwl_cover_stride
  import nwl_pkg::*;
#(
    parameter int OP_KINDS = int'(OP_CTZ) + 1
) (
    input logic                                                  i_clk,
    input logic                                                  i_rst_n,
    input logic                                                  i_word_used,
    input nwl_stride_e                                           i_stride,
    input logic                                                  i_active_c6,
    input logic                                                  i_active_c7,
    input logic        [PIPE_COUNT-1:0][OP_COUNT-1:0][OP_KINDS-1:0] i_op_hot_c6,
    input logic        [PIPE_COUNT-1:0][           1:0][OP_KINDS-1:0] i_op_hot_c7,
    input logic        [PIPE_COUNT-1:0][VALUE_BITS-1:0]            i_op1,
    input logic        [PIPE_COUNT-1:0][VALUE_BITS-1:0]            i_op2,
    input logic        [PIPE_COUNT-1:0][VALUE_BITS-1:0]            i_op3,
    input logic        [PIPE_COUNT-1:0][VALUE_BITS-1:0]            i_op4,
    input logic                                                  i_apply,
    input logic                                                  i_continue,
    input logic        [UC_INDEX_BITS-1:0]                         i_index,
    input logic        [UC_INDEX_BITS-1:0]                         i_next_index
);

  localparam int STRIDE_DELAY = 4;
  localparam int CTZ_BINS = 4;

  // Stride of the word from cycle 4 to its outcome in cycle 8
  logic [STRIDE_DELAY-1:0] strided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strided_r <= '0;
    end else begin
      strided_r <= {strided_r[STRIDE_DELAY-2:0], i_word_used && (i_stride != STRIDE_NONE)};
    end
  end

  // Result bins 0, 1 to 14, 15 to 31 and 32 of every CTZ of an active packet
  logic [CTZ_BINS-1:0] ctz_bin;

  function automatic logic [CTZ_BINS-1:0] bin_of(input logic [VALUE_BITS-1:0] count);
    logic [CTZ_BINS-1:0] bin;
    bin    = '0;
    bin[0] = count == 0;
    bin[1] = (count >= 1) && (count <= 14);
    bin[2] = (count >= 15) && (count <= 31);
    bin[3] = count == 32;
    return bin;
  endfunction

  always_comb begin
    ctz_bin = '0;
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (i_active_c6 && i_op_hot_c6[p][0][OP_CTZ]) ctz_bin |= bin_of(i_op1[p]);
      if (i_active_c6 && i_op_hot_c6[p][1][OP_CTZ]) ctz_bin |= bin_of(i_op2[p]);
      if (i_active_c7 && i_op_hot_c7[p][0][OP_CTZ]) ctz_bin |= bin_of(i_op3[p]);
      if (i_active_c7 && i_op_hot_c7[p][1][OP_CTZ]) ctz_bin |= bin_of(i_op4[p]);
    end
  end

  c_stride_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word_used && (i_stride == STRIDE_TWO));
  c_stride_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word_used && (i_stride == STRIDE_FOUR));
  c_stride_eight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word_used && (i_stride == STRIDE_EIGHT));
  c_ctz_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctz_bin[0]);
  c_ctz_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctz_bin[1]);
  c_ctz_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctz_bin[2]);
  c_ctz_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ctz_bin[3]);
  c_stride_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    strided_r[STRIDE_DELAY-1] && i_apply && i_continue && (i_next_index == i_index));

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
    .i_psel     (i_psel),
    .i_penable  (i_penable)
);

bind nwl_top nwl_cover_commit u_cover_commit (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_seg_valid  (i_seg_valid),
    .i_seg_start  (i_seg_start),
    .i_seg_end    (i_seg_end),
    .i_res_valid  (o_res_valid),
    .i_res_ready  (i_res_ready),
    .i_psel       (i_psel),
    .i_penable    (i_penable),
    .i_pwrite     (i_pwrite),
    .i_paddr      (i_paddr),
    .i_pwdata     (i_pwdata),
    .i_pstrb      (i_pstrb),
    .i_pready     (o_pready),
    .i_prdata     (o_prdata),
    .i_pslverr    (o_pslverr),
    .i_irq        (o_irq),
    .i_commit     (i_commit),
    .i_commit_done(o_commit_done)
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

bind nwl_step nwl_cover_csum u_cover_csum (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_active (active_r[LAST_CYCLE]),
    .i_csum_en(csum_en_r7),
    .i_size   (size),
    .i_kind   (kind)
);

// The operator results are taken from inside nwl_alu, cycles 6 and 7 of the step
bind nwl_step nwl_cover_stride u_cover_stride (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_word_used (active_r[3] && !ecc_r3 && !invalid_r3),
    .i_stride    (stride_r3),
    .i_active_c6 (active_r[5]),
    .i_active_c7 (active_r[6]),
    .i_op_hot_c6 (u_alu.op_hot_r),
    .i_op_hot_c7 (u_alu.tail_op_hot_r),
    .i_op1       (u_alu.head),
    .i_op2       (u_alu.partial_nxt),
    .i_op3       (u_alu.tail),
    .i_op4       (u_alu.result_nxt),
    .i_apply     (apply),
    .i_continue  (action_continue),
    .i_index     (ctx_last.index),
    .i_next_index(i_tc_next_index)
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
    .i_active      (bank_status.active),
    .i_in_use      (bank_status.in_use),
    .i_check_busy  (check_busy),
    .i_inflight    (inflight),
    .i_cmd         (cmd_new)
);

// =============================================================================
// Microcode errors: flips made by the testbench and their outcome at the ports
// =============================================================================
module nwl_cover_ecc
  import nwl_pkg::*, nwl_tb_regs_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic        [          1:0] i_res_valid,
    input logic                        i_res_ready,
    input nwl_result_t [          1:0] i_res,
    input logic                        i_psel,
    input logic                        i_penable,
    input logic                        i_pwrite,
    input logic        [         11:0] i_paddr,
    input logic                        i_pready,
    input logic        [         31:0] i_prdata,
    input logic                        i_pslverr,
    input int                          i_flip_count,
    input int                          i_flip_step,
    input int                          i_flip_engine,
    input logic                        i_flip_double,
    input logic                        i_flip_code
);

  localparam int LAST_STEP = STEP_COUNT - 1;

  int         flips_seen;
  logic       flip_now;
  logic       cmd_waited;
  logic       apb_done;
  logic [2:0] log_kind;

  assign apb_done = i_psel && i_penable && i_pready;

  // A flip is sampled at the first edge after the testbench counted it
  always_ff @(posedge i_clk) begin
    flips_seen <= i_flip_count;
  end
  assign flip_now = (i_flip_count != flips_seen);

  // CMD write that held PREADY low, so it was accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_waited <= 1'b0;
    end else if (apb_done) begin
      cmd_waited <= 1'b0;
    end else if (i_psel && i_penable && i_pwrite && i_paddr[11:2] == REG_CMD[11:2]) begin
      cmd_waited <= 1'b1;
    end
  end

  // ECC_LOG read: {VALID, UNCORR, TABLE} and ENGINE
  assign log_kind = apb_done && !i_pwrite && i_paddr[11:2] == REG_ECC_LOG[11:2] ?
      {i_prdata[0], i_prdata[1], i_prdata[2]} : 3'b000;

  function automatic logic ecc_result(input int first, input int last);
    logic seen;
    seen = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      seen |= i_res_valid[lane] && i_res_ready && i_res[lane].exc.kind == EXC_ECC &&
          int'(i_res[lane].exc.step) >= first && int'(i_res[lane].exc.step) <= last;
    end
    return seen;
  endfunction

  // Flip cases
  c_flip_single_data :
  cover property (@(posedge i_clk) flip_now && !i_flip_double && !i_flip_code);
  c_flip_single_code :
  cover property (@(posedge i_clk) flip_now && !i_flip_double && i_flip_code);
  c_flip_double_data :
  cover property (@(posedge i_clk) flip_now && i_flip_double && !i_flip_code);
  c_flip_double_code :
  cover property (@(posedge i_clk) flip_now && i_flip_double && i_flip_code);
  c_flip_step_first :
  cover property (@(posedge i_clk) flip_now && i_flip_step == 0);
  c_flip_step_middle :
  cover property (@(posedge i_clk) flip_now && i_flip_step > 0 && i_flip_step < LAST_STEP);
  c_flip_step_last :
  cover property (@(posedge i_clk) flip_now && i_flip_step == LAST_STEP);
  c_flip_engine0 :
  cover property (@(posedge i_clk) flip_now && i_flip_engine == 0);
  c_flip_engine1 :
  cover property (@(posedge i_clk) flip_now && i_flip_engine == 1);

  // ECC results by step
  c_ecc_result_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ecc_result(0, 0));
  c_ecc_result_middle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ecc_result(1, LAST_STEP - 1));
  c_ecc_result_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ecc_result(LAST_STEP, LAST_STEP));

  // Error log contents read over APB
  c_log_corr_engine0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_kind == 3'b100 && !i_prdata[3]);
  c_log_corr_engine1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_kind == 3'b100 && i_prdata[3]);
  c_log_uncorr_engine0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_kind == 3'b110 && !i_prdata[3]);
  c_log_uncorr_engine1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_kind == 3'b110 && i_prdata[3]);
  c_log_table_corr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_kind == 3'b101);
  c_log_table_uncorr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) log_kind == 3'b111);

  // CMD read of an uncorrectable word, and a check failing rule 8
  c_ecc_cmd_read_uncorr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_done && i_pslverr && cmd_waited);
  c_ecc_check_rule :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_done && !i_pwrite && i_paddr[11:2] == REG_CHECK_STATUS[11:2] &&
      i_prdata[7:4] == 4'(RULE_ECC));

endmodule

// =============================================================================
// Microcode RAM backdoor, engine e's copy of bank b at step s
// =============================================================================
module nwl_tb_flip
  import nwl_pkg::*;
(
    input logic i_flip_req,
    input int   i_step,
    input int   i_bank,
    input int   i_engine,
    input int   i_index,
    input int   i_bit
);

  for (genvar step = 0; step < STEP_COUNT; step++) begin : g_step
    for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
      for (genvar engine = 0; engine < 2; engine++) begin : g_engine
        always @(posedge i_flip_req) begin
          if (i_step == step && i_bank == bank && i_engine == engine) begin
            tb_top.u_dut.g_stage[step].u_stage.u_ucode.g_bank[bank].g_engine[engine].u_ram
                .backdoor_flip(i_index, i_bit);
          end
        end
      end
    end
  end

endmodule

bind tb_top nwl_cover_ecc u_cover_ecc (
    .i_clk        (clk),
    .i_rst_n      (tb_if.rst_n),
    .i_res_valid  (tb_if.res_valid),
    .i_res_ready  (tb_if.res_ready),
    .i_res        (tb_if.res),
    .i_psel       (tb_if.psel),
    .i_penable    (tb_if.penable),
    .i_pwrite     (tb_if.pwrite),
    .i_paddr      (tb_if.paddr),
    .i_pready     (tb_if.pready),
    .i_prdata     (tb_if.prdata),
    .i_pslverr    (tb_if.pslverr),
    .i_flip_count (tb_if.flip_count),
    .i_flip_step  (tb_if.flip_step),
    .i_flip_engine(tb_if.flip_engine),
    .i_flip_double(tb_if.flip_double),
    .i_flip_code  (tb_if.flip_code)
);

bind tb_top nwl_tb_flip u_flip (
    .i_flip_req(tb_if.flip_req),
    .i_step    (tb_if.flip_step),
    .i_bank    (tb_if.flip_bank),
    .i_engine  (tb_if.flip_engine),
    .i_index   (tb_if.flip_index),
    .i_bit     (tb_if.flip_bit)
);
