// =============================================================================
// fv_nwl_front.sv : Formal harness for in-flight counts up to dispatch
// =============================================================================

module fv_nwl_front
  import nwl_pkg::*, fv_nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SEG_COUNT-1:0]                 i_seg_valid,
    input logic [SEG_COUNT-1:0]                 i_seg_start,
    input logic [SEG_COUNT-1:0]                 i_seg_end,
    input logic [SEG_COUNT-1:0][EMPTY_BITS-1:0] i_seg_empty,
    input logic [SEG_COUNT-1:0]                 i_seg_error,
    input logic [SEG_COUNT-1:0][ PORT_BITS-1:0] i_seg_port,
    input logic [SEG_COUNT-1:0][  SEG_BITS-1:0] i_seg_data,
    input logic                                 i_prog_ok,

    input logic [ENGINE_COUNT-1:0] i_exit_valid,
    input logic [ENGINE_COUNT-1:0] i_exit_bank,

    input logic                 i_commit,
    input logic                 i_local_strobe,
    input logic                 i_arm_write,
    input logic [          1:0] i_arm_action,
    input logic                 i_crc_write,
    input logic [ CRC_BITS-1:0] i_crc_wdata,
    input logic [ CRC_BITS-1:0] i_crc_mask,
    input logic                 i_access_busy,
    input logic                 i_bank_write,
    input logic                 i_bank_write_sel,
    input logic                 i_check_finish,
    input nwl_check_res_t       i_check_result
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  // Packet sums wrap at the width of the in-flight count, as in nwl_commit.
  // The range checks below keep every sum under 512, so they are exact.
  localparam int LANES = 2;
  localparam int SUM_BITS = INFLIGHT_BITS;
  localparam int GAIN_BITS = INFLIGHT_BITS + 2;
  localparam int HELD_MAX = MAX_STARTS + 1 + WFIFO_DEPTH + LANES + STEPS_HELD_MAX;
  localparam int INFLIGHT_MAX = HELD_MAX + 1 + MAX_STARTS + 1;
  localparam int LAG_BITS = $clog2(STAMP_LAG + 1);
  localparam int FIFO_PTR_BITS = $clog2(WFIFO_SLOTS);
  localparam int FIFO_COUNT_BITS = $clog2(WFIFO_DEPTH + 1);
  localparam int FIFO_ROWS = WFIFO_SLOTS / WFIFO_BANKS;
  localparam int RAM_BANK_BITS = $clog2(WFIFO_BANKS);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                                    init_r;
  logic     [           1:0]               win_valid;
  nwl_win_t [           1:0]               win;
  logic     [BANK_COUNT-1:0][         2:0] inflight_inc;
  logic     [BANK_COUNT-1:0][         2:0] inflight_dec;
  logic     [BANK_COUNT-1:0]               in_use;
  logic     [BANK_COUNT-1:0]               beat_bank_use;

  // Read by a cover only, or not at all
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    active;
  logic     [BANK_COUNT-1:0][LAG_BITS-1:0] lag;
  /* verilator lint_on UNUSEDSIGNAL */

  fv_nwl_reset_first u_reset_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_init (init_r)
  );

  fv_nwl_rx_commit u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_skip          (!i_rst_n),
      .i_seg_valid     (i_seg_valid),
      .i_seg_start     (i_seg_start),
      .i_seg_end       (i_seg_end),
      .i_seg_empty     (i_seg_empty),
      .i_seg_error     (i_seg_error),
      .i_seg_port      (i_seg_port),
      .i_seg_data      (i_seg_data),
      .i_prog_ok       (i_prog_ok),
      .i_exit_valid    (i_exit_valid),
      .i_exit_bank     (i_exit_bank),
      .i_commit        (i_commit),
      .i_local_strobe  (i_local_strobe),
      .i_arm_write     (i_arm_write),
      .i_arm_action    (i_arm_action),
      .i_crc_write     (i_crc_write),
      .i_crc_wdata     (i_crc_wdata),
      .i_crc_mask      (i_crc_mask),
      .i_access_busy   (i_access_busy),
      .i_bank_write    (i_bank_write),
      .i_bank_write_sel(i_bank_write_sel),
      .i_check_finish  (i_check_finish),
      .i_check_result  (i_check_result),
      .o_win_valid     (win_valid),
      .o_win           (win),
      .o_inflight_inc  (inflight_inc),
      .o_inflight_dec  (inflight_dec),
      .o_active        (active),
      .o_lag           (lag),
      .o_in_use        (in_use),
      .o_beat_bank_use (beat_bank_use)
  );

  // ===========================================================================
  // Packets past the window FIFO
  // ===========================================================================
  // The packets from dispatch to the exit, with the bounds that fv_nwl_back
  // proves for the same count taken as assumptions
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] exit_count;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] steps_r;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_lanes;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      exit_count[bank] = SUM_BITS'(u_dut.u_commit.exit_count[bank]);
    end
  end

  fv_nwl_step_count #(
      .SUM_BITS (SUM_BITS),
      .GUARANTEE(1'b0)
  ) u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init      (init_r),
      .i_win_valid (win_valid),
      .i_win       (win),
      .i_exit_count(exit_count),
      .o_win_count (held_lanes),
      .o_count     (steps_r)
  );

  // ===========================================================================
  // Window FIFO slots
  // ===========================================================================
  // Slot s is RAM bank s mod 4, row s / 4. The slots from the read pointer
  // up to the write pointer hold the entries.
  logic [  FIFO_PTR_BITS-1:0]                      fifo_rd_ptr;
  logic [  FIFO_PTR_BITS-1:0]                      fifo_wr_ptr;
  logic [FIFO_COUNT_BITS-1:0]                      fifo_count;
  logic [FIFO_COUNT_BITS-1:0]                      fifo_pop;
  logic [    WFIFO_SLOTS-1:0]                      slot_valid;
  logic [    WFIFO_SLOTS-1:0]                      slot_last;
  logic [    WFIFO_SLOTS-1:0]                      slot_head;
  logic [    WFIFO_SLOTS-1:0]                      slot_bank;
  logic [    WFIFO_SLOTS-1:0][FIFO_COUNT_BITS-1:0] slot_room;

  assign fifo_rd_ptr = u_dut.u_rx.u_wfifo.rd_ptr_r;
  assign fifo_wr_ptr = u_dut.u_rx.u_wfifo.wr_ptr_r;
  assign fifo_count  = u_dut.u_rx.u_wfifo.count_r;
  assign fifo_pop    = u_dut.u_rx.u_wfifo.pop_count;

  for (genvar ram = 0; ram < WFIFO_BANKS; ram++) begin : g_fifo_bank
    for (genvar row = 0; row < FIFO_ROWS; row++) begin : g_fifo_row
      localparam logic [FIFO_PTR_BITS-1:0] SLOT = FIFO_PTR_BITS'(row * WFIFO_BANKS + ram);
      /* verilator lint_off UNUSEDSIGNAL */
      nwl_win_t                 word;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [FIFO_PTR_BITS-1:0] offset;
      assign word             = nwl_win_t'(u_dut.u_rx.u_wfifo.g_bank[ram].u_ram.mem_r[row]);
      assign offset           = SLOT - fifo_rd_ptr;
      assign slot_valid[SLOT] = FIFO_PTR_BITS'(fifo_count) > offset;
      assign slot_last[SLOT]  = (SLOT + 1'b1 == fifo_wr_ptr);
      assign slot_head[SLOT]  = (SLOT == fifo_rd_ptr);
      assign slot_room[SLOT]  = FIFO_COUNT_BITS'(fifo_wr_ptr - SLOT);
      assign slot_bank[SLOT]  = word.epoch[0];
    end
  end

  // ===========================================================================
  // Write and read lanes of the window FIFO
  // ===========================================================================
  logic [WFIFO_BANKS-1:0]                                  keep;
  logic [WFIFO_BANKS-1:0]                                  keep_bank;
  logic [ BANK_COUNT-1:0][SUM_BITS-1:0]                    kept;
  logic [WFIFO_BANKS-1:0]                                  row_bank;
  logic [      LANES-1:0]                                  pop_bank;
  logic [ BANK_COUNT-1:0][SUM_BITS-1:0]                    popped;
  logic [WFIFO_BANKS-1:0][FIFO_PTR_BITS-1:0]               write_slot;
  logic [WFIFO_BANKS-1:0][FIFO_PTR_BITS-1:0]               write_place;
  logic [      LANES-1:0][FIFO_PTR_BITS-1:0]               read_slot;
  logic [      LANES-1:0][FIFO_PTR_BITS-1:0]               read_place;

  // The banks of the entries read are taken through the read row and bank
  // select of nwl_wfifo, in the same way as its read data
  always_comb begin
    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      keep[lane]      = u_dut.u_rx.u_wfifo.keep[lane];
      keep_bank[lane] = u_dut.u_rx.u_wfifo.wr_win[lane].epoch[0];
    end
    for (int ram = 0; ram < WFIFO_BANKS; ram++) begin
      row_bank[ram] = slot_bank[{u_dut.u_rx.u_wfifo.bank_rd_row[ram], RAM_BANK_BITS'(ram)}];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      pop_bank[lane] = row_bank[u_dut.u_rx.u_wfifo.rd_bank_nxt[lane]];
    end

    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      kept[bank]   = '0;
      popped[bank] = '0;
      for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
        kept[bank] = kept[bank] + SUM_BITS'(keep[lane] && (keep_bank[lane] == 1'(bank)));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        popped[bank] = popped[bank] + SUM_BITS'((fifo_pop > FIFO_COUNT_BITS'(lane))
                                                && (pop_bank[lane] == 1'(bank)));
      end
    end

    for (int lane = 0; lane < WFIFO_BANKS; lane++) begin
      logic [RAM_BANK_BITS-1:0] ram;
      ram               = fifo_wr_ptr[RAM_BANK_BITS-1:0] + RAM_BANK_BITS'(lane);
      write_slot[lane]  = fifo_wr_ptr + FIFO_PTR_BITS'(lane);
      write_place[lane] = {u_dut.u_rx.u_wfifo.bank_wr_row[ram], ram};
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [RAM_BANK_BITS-1:0] ram;
      ram              = u_dut.u_rx.u_wfifo.rd_bank_nxt[lane];
      read_slot[lane]  = fifo_rd_ptr + FIFO_PTR_BITS'(lane);
      read_place[lane] = {u_dut.u_rx.u_wfifo.bank_rd_row[ram], ram};
    end
  end

  // ===========================================================================
  // Window FIFO tags
  // ===========================================================================
  // Each slot carries the number of bank 1 entries from the slot to the tail.
  // The tag of the read pointer is the bank 1 share of the FIFO, and the
  // chain of tags from slot to slot ties it to the bank bit of every entry.
  // Only bank 1 is tagged, since the shares of the two banks add up to the
  // occupancy.
  logic [WFIFO_BANKS-1:0][FIFO_COUNT_BITS-1:0]            keep_after;
  logic [FIFO_COUNT_BITS-1:0]                             keep_one;
  logic [WFIFO_SLOTS-1:0][FIFO_COUNT_BITS-1:0]            tag_r;
  logic [WFIFO_SLOTS-1:0][FIFO_COUNT_BITS-1:0]            tag_nxt;
  logic [ BANK_COUNT-1:0][       SUM_BITS-1:0]            share_r;

  always_comb begin
    keep_one = '0;
    for (int lane = WFIFO_BANKS - 1; lane >= 0; lane--) begin
      keep_one         = keep_one + FIFO_COUNT_BITS'(keep[lane] && keep_bank[lane]);
      keep_after[lane] = keep_one;
    end
    for (int slot = 0; slot < WFIFO_SLOTS; slot++) begin
      logic [FIFO_PTR_BITS-1:0] lane;
      lane = FIFO_PTR_BITS'(slot) - fifo_wr_ptr;
      if ((lane < FIFO_PTR_BITS'(WFIFO_BANKS)) && keep[lane[RAM_BANK_BITS-1:0]]) begin
        tag_nxt[slot] = keep_after[lane[RAM_BANK_BITS-1:0]];
      end else begin
        tag_nxt[slot] = tag_r[slot] + keep_one;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r   <= '0;
      share_r <= '0;
    end else begin
      tag_r <= tag_nxt;
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        share_r[bank] <= share_r[bank] + kept[bank] - popped[bank];
      end
    end
  end

  // ===========================================================================
  // Windows of each bank past the write lanes
  // ===========================================================================
  // Kept windows less exits, and windows read from the RAM less exits
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] written_r;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      issued_r  <= '0;
    end else begin
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        written_r[bank] <= written_r[bank] + kept[bank] - exit_count[bank];
        issued_r[bank]  <= issued_r[bank] + popped[bank] - exit_count[bank];
      end
    end
  end

  // ===========================================================================
  // Packets of each bank, stamping to exit
  // ===========================================================================
  // Counted from the capture register, where the stamped starts of a beat are
  // first counted, to the output register of the last step. The starts still
  // in the input register are covered by the stamp lag instead.
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] counted;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_rx;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_fifo;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_steps;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_issued;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] held_written;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      held_rx[bank] = SUM_BITS'(u_dut.u_rx.pend_r
                                && (u_dut.u_rx.pend_stamp_r.epoch[0] == 1'(bank)));
      for (int lane = 0; lane < MAX_STARTS; lane++) begin
        held_rx[bank] = held_rx[bank] + SUM_BITS'(u_dut.u_rx.cap_valid_r[lane]
                        && (u_dut.u_rx.cap_stamp_r[lane].epoch[0] == 1'(bank)));
      end

      // The RAM share and the read lanes make up the window FIFO
      held_fifo[bank]    = share_r[bank] + held_lanes[bank];
      held_steps[bank]   = steps_r[bank];
      held_issued[bank]  = held_lanes[bank] + held_steps[bank];
      held_written[bank] = share_r[bank] + held_issued[bank];

      held[bank] = held_rx[bank] + held_written[bank];

      // The count, with the increments and decrements still on their way.
      // The decrement port adds the drops registered in the window FIFO.
      counted[bank] = SUM_BITS'(u_dut.u_commit.inflight_r[bank])
                    + SUM_BITS'(u_dut.u_rx.cap_inc_r[bank])
                    + SUM_BITS'(u_dut.u_rx.inflight_inc_r[bank])
                    - SUM_BITS'(u_dut.u_rx.cap_dec_r[bank]) - SUM_BITS'(inflight_dec[bank]);
    end
  end

  // ===========================================================================
  // Decode and write-lane ledgers
  // ===========================================================================
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] decode_out;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] decode_in;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] write_in;
  logic [BANK_COUNT-1:0][SUM_BITS-1:0] write_out;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      decode_in[bank] = SUM_BITS'(u_dut.u_rx.decode_inc[bank])
                      - SUM_BITS'(u_dut.u_rx.decode_dec[bank])
                      + SUM_BITS'(u_dut.u_rx.pend_r
                                  && (u_dut.u_rx.pend_stamp_r.epoch[0] == 1'(bank)));
      decode_out[bank] = SUM_BITS'(u_dut.u_rx.pend_nxt
                                   && (u_dut.u_rx.pend_stamp_nxt.epoch[0] == 1'(bank)));
      write_in[bank]   = '0;
      for (int lane = 0; lane < MAX_STARTS; lane++) begin
        decode_out[bank] = decode_out[bank] + SUM_BITS'(u_dut.u_rx.lane_valid[lane]
                           && (u_dut.u_rx.lane_stamp[lane].epoch[0] == 1'(bank)));
        write_in[bank]   = write_in[bank] + SUM_BITS'(u_dut.u_rx.cap_valid_r[lane]
                           && (u_dut.u_rx.cap_stamp_r[lane].epoch[0] == 1'(bank)));
      end
      write_out[bank] = kept[bank] + SUM_BITS'(u_dut.u_rx.u_wfifo.drop_dec_nxt[bank]);
    end
  end

  // ===========================================================================
  // Count changes
  // ===========================================================================
  logic [BANK_COUNT-1:0][GAIN_BITS-1:0] gain;
  logic [BANK_COUNT-1:0][GAIN_BITS-1:0] loss;

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      gain[bank] = GAIN_BITS'(u_dut.u_commit.inflight_r[bank]) + GAIN_BITS'(inflight_inc[bank]);
      loss[bank] = GAIN_BITS'(inflight_dec[bank]) + GAIN_BITS'(u_dut.u_commit.exit_count[bank]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef FORMAL
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    // The count of a bank equals its packets between stamping and exit
    f_exact :
    assert property (@(posedge i_clk) !i_rst_n || (counted[bank] == held[bank]));

    f_inflight_range :
    assert property (@(posedge i_clk) !i_rst_n
                     || (u_dut.u_commit.inflight_r[bank] <= INFLIGHT_BITS'(INFLIGHT_MAX)));

    f_no_underflow :
    assert property (@(posedge i_clk) !i_rst_n || (gain[bank] >= loss[bank]));

    // The same count split at the window FIFO write lanes and read port
    f_rx_part :
    assert property (@(posedge i_clk) !i_rst_n
                     || (counted[bank] == held_rx[bank] + written_r[bank]));

    f_ram_part :
    assert property (@(posedge i_clk) !i_rst_n
                     || (written_r[bank] == share_r[bank] + issued_r[bank]));

    f_issued_part :
    assert property (@(posedge i_clk) !i_rst_n || (issued_r[bank] == held_issued[bank]));

    // Every window of a beat is passed on, kept pending or counted as surplus
    f_decode_ledger :
    assert property (@(posedge i_clk) !i_rst_n || (decode_out[bank] == decode_in[bank]));

    f_write_ledger :
    assert property (@(posedge i_clk) !i_rst_n || (write_out[bank] == write_in[bank]));

    f_surplus_counted :
    assert property (@(posedge i_clk) !i_rst_n
                     || (u_dut.u_rx.cap_dec_r[bank] <= u_dut.u_rx.cap_inc_r[bank]));

    // The starts counted in the capture register are still held there
    f_capture_held :
    assert property (@(posedge i_clk) !i_rst_n || (SUM_BITS'(u_dut.u_rx.cap_inc_r[bank])
                     <= SUM_BITS'(u_dut.u_rx.cap_dec_r[bank]) + held_rx[bank]));

    // A bank out of use has no packet anywhere from the input register on
    f_free_empty :
    assert property (@(posedge i_clk) !i_rst_n || in_use[bank]
                     || ((held[bank] == '0) && !beat_bank_use[bank]));
  end

  // Receive bookkeeping: one bank per beat, at most four stamped and one
  // surplus, capture lanes from lane 0 up
  f_capture_lanes :
  assert property (@(posedge i_clk) !i_rst_n
                   || (((u_dut.u_rx.cap_valid_r + 1'b1) & u_dut.u_rx.cap_valid_r) == '0));

  f_capture_counts :
  assert property (@(posedge i_clk) !i_rst_n || (((u_dut.u_rx.cap_inc_r[0] == '0)
                   || (u_dut.u_rx.cap_inc_r[1] == '0)) && ((u_dut.u_rx.inflight_inc_r[0] == '0)
                   || (u_dut.u_rx.inflight_inc_r[1] == '0))));

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_count_range
    f_count_range :
    assert property (@(posedge i_clk) !i_rst_n
                     || ((u_dut.u_rx.cap_inc_r[bank] <= 3'(MAX_STARTS))
                         && (u_dut.u_rx.inflight_inc_r[bank] <= 3'(MAX_STARTS))
                         && (u_dut.u_rx.cap_dec_r[bank] <= 3'd1)));
  end

  // Window FIFO bookkeeping
  f_fifo_pointers :
  assert property (@(posedge i_clk) !i_rst_n || ((fifo_count <= FIFO_COUNT_BITS'(WFIFO_DEPTH))
                   && (fifo_wr_ptr == fifo_rd_ptr + FIFO_PTR_BITS'(fifo_count))));

  f_fifo_read_lanes :
  assert property (@(posedge i_clk) !i_rst_n || !win_valid[1] || win_valid[0]);

  for (genvar lane = 0; lane < WFIFO_BANKS; lane++) begin : g_write_place
    f_write_place :
    assert property (@(posedge i_clk) !i_rst_n || (write_place[lane] == write_slot[lane]));
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read_place
    f_read_place :
    assert property (@(posedge i_clk) !i_rst_n || (read_place[lane] == read_slot[lane]));
  end

  // Bank shares of the RAM, tied to the entries by the tags
  f_share_sum :
  assert property (@(posedge i_clk) !i_rst_n
                   || (share_r[0] + share_r[1] == SUM_BITS'(fifo_count)));

  f_share_range :
  assert property (@(posedge i_clk) !i_rst_n || (share_r[1] <= SUM_BITS'(fifo_count)));

  for (genvar slot = 0; slot < WFIFO_SLOTS; slot++) begin : g_tag_check
    localparam int NEXT = (slot + 1) % WFIFO_SLOTS;

    f_tag_head :
    assert property (@(posedge i_clk) !i_rst_n || !slot_valid[slot] || !slot_head[slot]
                     || (SUM_BITS'(tag_r[slot]) == share_r[1]));

    f_tag_chain :
    assert property (@(posedge i_clk) !i_rst_n || !slot_valid[slot]
                     || (tag_r[slot] == (slot_last[slot] ? '0 : tag_r[NEXT])
                         + FIFO_COUNT_BITS'(slot_bank[slot])));

    f_tag_range :
    assert property (@(posedge i_clk) !i_rst_n || !slot_valid[slot]
                     || (tag_r[slot] <= slot_room[slot]));
  end

  // Reach
  c_drain :
  cover property (@(posedge i_clk) i_rst_n && !in_use[0] && (lag[1] != '0) && (held[0] == '0)
                  && (held[1] != '0));

  c_two_banks :
  cover property (@(posedge i_clk) i_rst_n && (held_fifo[0] != '0) && (held_fifo[1] != '0));
`else
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank_check
    a_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) counted[bank] == held[bank]);

    a_inflight_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.u_commit.inflight_r[bank] <= INFLIGHT_BITS'(INFLIGHT_MAX));

    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gain[bank] >= loss[bank]);

    a_rx_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted[bank] == held_rx[bank] + written_r[bank]);

    a_ram_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r[bank] == share_r[bank] + issued_r[bank]);

    a_issued_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issued_r[bank] == held_issued[bank]);

    a_decode_ledger :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) decode_out[bank] == decode_in[bank]);

    a_write_ledger :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_out[bank] == write_in[bank]);

    a_free_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_use[bank] |-> ((held[bank] == '0) && !beat_bank_use[bank]));
  end

  a_fifo_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fifo_count <= FIFO_COUNT_BITS'(WFIFO_DEPTH))
    && (fifo_wr_ptr == fifo_rd_ptr + FIFO_PTR_BITS'(fifo_count)));

  for (genvar lane = 0; lane < WFIFO_BANKS; lane++) begin : g_write_place
    a_write_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) write_place[lane] == write_slot[lane]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read_place
    a_read_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_place[lane] == read_slot[lane]);
  end

  a_share_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    share_r[0] + share_r[1] == SUM_BITS'(fifo_count));

  for (genvar slot = 0; slot < WFIFO_SLOTS; slot++) begin : g_tag_check
    localparam int NEXT = (slot + 1) % WFIFO_SLOTS;

    a_tag_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_valid[slot] && slot_head[slot]) |-> (SUM_BITS'(tag_r[slot]) == share_r[1]));

    a_tag_chain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid[slot] |-> (tag_r[slot] == (slot_last[slot] ? '0 : tag_r[NEXT])
                            + FIFO_COUNT_BITS'(slot_bank[slot])));

    a_tag_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid[slot] |-> (tag_r[slot] <= slot_room[slot]));
  end

  c_two_banks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (held_fifo[0] != '0) && (held_fifo[1] != '0));
`endif

endmodule
