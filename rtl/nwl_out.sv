// =============================================================================
// nwl_out.sv : In-order merge, result FIFO and gap count
// =============================================================================

module nwl_out
  import nwl_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [ENGINE_COUNT-1:0] i_ctx_valid,
    input  nwl_ctx_t    [ENGINE_COUNT-1:0] i_ctx,
    output logic        [             1:0] o_res_valid,
    input  logic                           i_res_ready,
    output nwl_result_t [             1:0] o_res,
    output logic        [             1:0] o_drop
);

  localparam int LANE_COUNT = 2;
  localparam int LANE_BITS = $clog2(LANE_COUNT + 1);
  localparam int RES_BITS = $bits(nwl_result_t);
  localparam int INDEX_BITS = $clog2(RFIFO_DEPTH);
  localparam int COUNT_BITS = INDEX_BITS + 1;
  localparam int BANK_DEPTH = RFIFO_DEPTH / RFIFO_BANKS;
  localparam int ADDR_BITS = $clog2(BANK_DEPTH);

  localparam logic [COUNT_BITS-1:0] FIFO_FULL = COUNT_BITS'(RFIFO_DEPTH);
  localparam logic [COUNT_BITS-1:0] FIFO_ONE_LEFT = COUNT_BITS'(RFIFO_DEPTH - 1);
  localparam logic [LANE_BITS-1:0] LANES_FULL = LANE_BITS'(LANE_COUNT);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  // Merge
  logic                                         merge_ptr_r;
  logic                                         merge_ptr_nxt;
  logic                                         merge_other;
  logic        [ LANE_COUNT-1:0]                merge_valid;
  nwl_result_t [ LANE_COUNT-1:0]                merge_res;
  logic        [ LANE_COUNT-1:0][ GAP_BITS-1:0] merge_lost;
  logic        [   GAP_BITS-1:0]                merge_lost_both;

  logic        [ LANE_COUNT-1:0]                m1_valid_r;
  nwl_result_t [ LANE_COUNT-1:0]                m1_res_r;
  logic        [ LANE_COUNT-1:0][ GAP_BITS-1:0] m1_lost_r;
  logic        [   GAP_BITS-1:0]                m1_lost_both_r;

  // Room check and gap carry
  logic                                         room_one;
  logic                                         room_two;
  logic        [ LANE_COUNT-1:0]                keep;
  logic        [ LANE_COUNT-1:0]                drop;
  logic        [  LANE_BITS-1:0]                write_count;
  nwl_result_t [ LANE_COUNT-1:0]                write_res;
  logic        [   GAP_BITS-1:0]                carry_r;
  logic        [   GAP_BITS-1:0]                carry_nxt;
  logic        [            1:0]                drop_r;
  logic        [            1:0]                drop_nxt;

  // FIFO state
  logic        [ INDEX_BITS-1:0]                wr_ptr_r;
  logic        [ INDEX_BITS-1:0]                wr_ptr_nxt;
  logic        [ INDEX_BITS-1:0]                head_r;
  logic        [ INDEX_BITS-1:0]                head_nxt;
  logic        [ COUNT_BITS-1:0]                count_r;
  logic        [ COUNT_BITS-1:0]                count_nxt;
  logic        [ COUNT_BITS-1:0]                unread_r;
  logic        [ COUNT_BITS-1:0]                unread_nxt;
  logic        [  LANE_BITS-1:0]                held_r;
  logic        [  LANE_BITS-1:0]                held_nxt;

  // Read, skid and output registers
  logic                                         out_load;
  logic                                         skid_empty;
  logic                                         skid_one;
  logic        [ LANE_COUNT-1:0]                bank_valid;
  nwl_result_t [ LANE_COUNT-1:0]                bank_res;
  logic        [ LANE_COUNT-1:0]                front_valid;
  nwl_result_t [ LANE_COUNT-1:0]                front_res;
  logic        [ LANE_COUNT-1:0]                skid_valid_r;
  logic        [ LANE_COUNT-1:0]                skid_valid_nxt;
  nwl_result_t [ LANE_COUNT-1:0]                skid_res_r;
  logic        [ LANE_COUNT-1:0]                skid_write;
  logic        [  LANE_BITS-1:0]                held_left;
  logic        [  LANE_BITS-1:0]                read_space;
  logic        [  LANE_BITS-1:0]                read_count;
  logic        [  LANE_BITS-1:0]                move_count;
  logic        [ LANE_COUNT-1:0]                out_valid_r;
  logic        [ LANE_COUNT-1:0]                out_valid_nxt;
  nwl_result_t [ LANE_COUNT-1:0]                out_res_r;
  nwl_result_t [ LANE_COUNT-1:0]                out_res_nxt;

  // Banks, lane held by each bank
  logic        [RFIFO_BANKS-1:0]                wr_lane;
  logic        [RFIFO_BANKS-1:0]                rd_lane;
  logic        [RFIFO_BANKS-1:0]                bank_wr_en;
  logic        [RFIFO_BANKS-1:0][ADDR_BITS-1:0] bank_wr_addr;
  logic        [RFIFO_BANKS-1:0][ RES_BITS-1:0] bank_wr_data;
  logic        [RFIFO_BANKS-1:0]                bank_rd_en;
  logic        [RFIFO_BANKS-1:0][ADDR_BITS-1:0] bank_rd_addr;
  logic        [RFIFO_BANKS-1:0][ RES_BITS-1:0] bank_rd_data;

  // ===========================================================================
  // Merge and format
  // ===========================================================================
  // Lane 0 is the engine the pointer names, lane 1 the other engine
  always_comb begin
    merge_other     = ~merge_ptr_r;
    merge_valid[0]  = i_ctx_valid[merge_ptr_r];
    merge_valid[1]  = i_ctx_valid[merge_other];
    merge_res[0]    = ctx_to_result(i_ctx[merge_ptr_r]);
    merge_res[1]    = ctx_to_result(i_ctx[merge_other]);

    // Loss if dropped, ahead of the room check
    merge_lost[0]   = gap_add(merge_res[0].gap, GAP_BITS'(1));
    merge_lost[1]   = gap_add(merge_res[1].gap, GAP_BITS'(1));
    merge_lost_both = gap_add(merge_lost[0], merge_lost[1]);

    merge_ptr_nxt   = merge_ptr_r ^ (merge_valid[0] && !merge_valid[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_ptr_r <= 1'b0;
      m1_valid_r  <= '0;
    end else begin
      merge_ptr_r <= merge_ptr_nxt;
      m1_valid_r  <= merge_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_valid[0]) begin
      m1_res_r       <= merge_res;
      m1_lost_r      <= merge_lost;
      m1_lost_both_r <= merge_lost_both;
    end
  end

  // ===========================================================================
  // Room check and gap carry
  // ===========================================================================
  // Room is judged on the registered count, so slots freed in this cycle
  // are only seen by the next one.
  always_comb begin
    room_one         = count_r < FIFO_FULL;
    room_two         = count_r < FIFO_ONE_LEFT;

    keep[0]          = m1_valid_r[0] && room_one;
    keep[1]          = m1_valid_r[1] && room_two;
    drop[0]          = m1_valid_r[0] && !room_one;
    drop[1]          = m1_valid_r[1] && !room_two;

    write_count      = LANE_BITS'(keep[0]) + LANE_BITS'(keep[1]);
    drop_nxt         = 2'(drop[0]) + 2'(drop[1]);

    // Lane 0 takes the carried loss, lane 1 is written only behind it
    write_res        = m1_res_r;
    write_res[0].gap = gap_add(m1_res_r[0].gap, carry_r);

    if (keep[0]) begin
      carry_nxt = drop[1] ? m1_lost_r[1] : '0;
    end else if (drop[0]) begin
      carry_nxt = gap_add(carry_r, drop[1] ? m1_lost_both_r : m1_lost_r[0]);
    end else begin
      carry_nxt = carry_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r <= '0;
      drop_r  <= '0;
    end else begin
      carry_r <= carry_nxt;
      drop_r  <= drop_nxt;
    end
  end

  assign o_drop = drop_r;

  // ===========================================================================
  // Bank write
  // ===========================================================================
  // Entry index i sits in bank i[0] at address i / 2
  always_comb begin
    for (int bank = 0; bank < RFIFO_BANKS; bank++) begin
      wr_lane[bank]      = wr_ptr_r[0] ^ bank[0];
      bank_wr_en[bank]   = keep[wr_lane[bank]];
      bank_wr_addr[bank] = ADDR_BITS'((wr_ptr_r + INDEX_BITS'(wr_lane[bank])) >> 1);
      bank_wr_data[bank] = write_res[wr_lane[bank]];
    end
  end

  // ===========================================================================
  // Bank read
  // ===========================================================================
  // The two bank outputs act as the prefetch stage. Their entries still count
  // against the FIFO room until they move on. The skid fill alone sets how
  // many move: all of them behind an empty skid, the oldest behind a skid
  // holding one result, none behind a full skid. The FIFO control therefore
  // never sees i_res_ready.
  //
  // The macro read data is valid only in the cycle after a read, so a held
  // entry is read again in every cycle it stays. The banks therefore read the
  // entries head_nxt to head_nxt + held_nxt - 1, and a bank never has a held
  // entry and a new entry to read in one cycle.
  always_comb begin
    skid_empty = !skid_valid_r[0];
    skid_one   = skid_valid_r[0] && !skid_valid_r[1];
    if (skid_empty) begin
      move_count = held_r;
    end else if (skid_one && (held_r != '0)) begin
      move_count = LANE_BITS'(1);
    end else begin
      move_count = '0;
    end
    held_left  = held_r - move_count;
    read_space = LANES_FULL - held_left;
    read_count = (unread_r < COUNT_BITS'(read_space)) ? LANE_BITS'(unread_r) : read_space;
    head_nxt   = head_r + INDEX_BITS'(move_count);
    held_nxt   = held_left + read_count;

    for (int bank = 0; bank < RFIFO_BANKS; bank++) begin
      rd_lane[bank]      = head_nxt[0] ^ bank[0];
      bank_rd_en[bank]   = LANE_BITS'(rd_lane[bank]) < held_nxt;
      bank_rd_addr[bank] = ADDR_BITS'((head_nxt + INDEX_BITS'(rd_lane[bank])) >> 1);
    end

    // Oldest held entry to lane 0
    bank_valid[0] = held_r != '0;
    bank_valid[1] = held_r == LANES_FULL;
    bank_res[0] = bank_rd_data[head_r[0]];
    bank_res[1] = bank_rd_data[!head_r[0]];

    wr_ptr_nxt = wr_ptr_r + INDEX_BITS'(write_count);
    unread_nxt = unread_r + COUNT_BITS'(write_count) - COUNT_BITS'(read_count);
    count_nxt = count_r + COUNT_BITS'(write_count) - COUNT_BITS'(move_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      head_r   <= '0;
      count_r  <= '0;
      unread_r <= '0;
      held_r   <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      head_r   <= head_nxt;
      count_r  <= count_nxt;
      unread_r <= unread_nxt;
      held_r   <= held_nxt;
    end
  end

  // ===========================================================================
  // Skid and output registers
  // ===========================================================================
  // i_res_ready only steers these two registers. The front pair is the two
  // oldest results behind the output: the skid entries first, then the bank
  // outputs. The output register loads it, else the skid register takes it,
  // so a skid holding one result takes the oldest bank output as its second
  // lane either way.
  always_comb begin
    front_valid = bank_valid;
    front_res   = bank_res;
    if (skid_one) begin
      front_valid = {bank_valid[0], 1'b1};
      front_res   = {bank_res[0], skid_res_r[0]};
    end else if (!skid_empty) begin
      front_valid = skid_valid_r;
      front_res   = skid_res_r;
    end

    out_load      = !out_valid_r[0] || i_res_ready;
    skid_write[0] = !out_load && skid_empty && bank_valid[0];
    skid_write[1] = !out_load && !skid_valid_r[1] && front_valid[1];

    if (out_load) begin
      out_valid_nxt  = front_valid;
      out_res_nxt    = front_res;
      skid_valid_nxt = '0;
    end else begin
      out_valid_nxt  = out_valid_r;
      out_res_nxt    = out_res_r;
      skid_valid_nxt = front_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= '0;
      skid_valid_r <= '0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && out_valid_nxt[0]) begin
      out_res_r <= out_res_nxt;
    end
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      if (skid_write[lane]) begin
        skid_res_r[lane] <= front_res[lane];
      end
    end
  end

  assign o_res_valid = out_valid_r;
  assign o_res       = out_res_r;

  // ===========================================================================
  // Result FIFO banks
  // ===========================================================================
  for (genvar bank = 0; bank < RFIFO_BANKS; bank++) begin : g_bank
    nwl_ram_tp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RES_BITS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (bank_wr_en[bank]),
        .i_wr_addr(bank_wr_addr[bank]),
        .i_wr_data(bank_wr_data[bank]),
        .i_rd_en  (bank_rd_en[bank]),
        .i_rd_addr(bank_rd_addr[bank]),
        .o_rd_data(bank_rd_data[bank])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (RFIFO_BANKS != LANE_COUNT || ENGINE_COUNT != LANE_COUNT) begin : g_geometry_check
    $error("nwl_out expects two engines and two FIFO banks");
  end

  // Engines
  a_engine_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctx_valid[merge_other] |-> i_ctx_valid[merge_ptr_r]);

  // FIFO pointers and counts
  a_count_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FIFO_FULL);

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == unread_r + COUNT_BITS'(held_r));

  a_held_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= LANES_FULL);

  a_ptr_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ptr_r == head_r + count_r[INDEX_BITS-1:0]);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r + COUNT_BITS'(write_count) <= FIFO_FULL);

  a_no_read_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_BITS'(read_count) <= unread_r);

  // Drops only at a full FIFO, older result kept first
  a_keep_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep[1] |-> keep[0]);

  a_drop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drop != '0) |-> (count_r >= FIFO_ONE_LEFT));

  // Same-cycle write and read of one entry never happen
  for (genvar bank = 0; bank < RFIFO_BANKS; bank++) begin : g_bank_check
    a_bank_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_wr_en[bank] && bank_rd_en[bank]) |-> (bank_wr_addr[bank] != bank_rd_addr[bank]));
  end

  // Result stream
  a_m1_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m1_valid_r[1] |-> m1_valid_r[0]);

  a_res_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid[1] |-> o_res_valid[0]);

  // Skid register
  a_skid_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r[1] |-> skid_valid_r[0]);

  a_skid_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r[0] |-> out_valid_r[0]);

  a_skid_to_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skid_valid_r[0] && i_res_ready) |=> o_res_valid[0] && (o_res[0] == $past(
      skid_res_r[0]
  )));

  a_skid_pair_to_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skid_valid_r[1] && i_res_ready) |=> o_res_valid[1] && (o_res[1] == $past(
      skid_res_r[1]
  )));

  a_skid_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skid_one && (held_r != '0) && i_res_ready) |=> o_res_valid[1] && (o_res[1] == $past(
      bank_res[0]
  )));

  a_skid_full_no_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r[1] |-> (move_count == '0));

  a_skid_one_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_one |-> (move_count == LANE_BITS'(held_r != '0)));

  a_skid_top_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (skid_one && (held_r != '0) && !out_load) |=> (skid_valid_r == 2'b11));

  // Resume rate, two results whenever two wait behind the output
  logic [LANE_BITS:0] behind_count;

  assign behind_count = (LANE_BITS + 1)'(skid_valid_r[0]) + (LANE_BITS + 1)'(skid_valid_r[1])
      + (LANE_BITS + 1)'(held_r);

  a_load_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_load && (behind_count >= (LANE_BITS + 1)'(LANE_COUNT))) |=> (o_res_valid == 2'b11));

  a_resume_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_res_ready && o_res_valid[0]) ##1 i_res_ready |=> (o_res_valid == 2'b11) || ($past(
      behind_count
  ) < (LANE_BITS + 1)'(LANE_COUNT)));

  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_res_valid != '0) && !i_res_ready) |=> ($stable(
      o_res_valid
  ) && $stable(
      o_res
  )));
`endif

endmodule
