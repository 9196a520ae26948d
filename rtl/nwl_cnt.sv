// =============================================================================
// nwl_cnt.sv : Event counters and microcode error log
// =============================================================================

module nwl_cnt
  import nwl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input nwl_rx_evt_t                                  i_rx_evt,
    input logic        [1:0]                            i_res_drop,
    input logic        [1:0]                            i_res_valid,
    input logic                                         i_res_ready,
    input logic        [1:0][$bits(nwl_exc_kind_e)-1:0] i_res_kind,
    input logic                                         i_accept_commit,
    input logic                                         i_accept_revert,
    input logic                                         i_refuse,

    input  nwl_ecc_evt_t [STEP_COUNT-1:0][ENGINE_COUNT-1:0] i_ecc_evt,
    input  nwl_ecc_evt_t                                    i_tbl_ecc,
    input  logic                                            i_tbl_ecc_valid,
    input  logic         [ STEP_BITS-1:0]                   i_tbl_step,
    input  logic                                            i_log_clear,
    output logic                                            o_ecc_corr,
    output logic                                            o_ecc_uncorr,

    input  logic [ 9:0] i_rd_word,
    output logic        o_rd_hit,
    output logic [31:0] o_rd_data
);

  // ===========================================================================
  // Counters
  // ===========================================================================
  localparam int REG_BITS = 32;
  localparam int WORD_BITS = 10;
  localparam int KIND_BITS = $bits(nwl_exc_kind_e);
  localparam int KIND_COUNT = int'(EXC_DEPTH) + 1;
  localparam int SOURCE_COUNT = STEP_COUNT * ENGINE_COUNT;
  localparam int INC_BITS = $clog2(SOURCE_COUNT + 1);

  // Counter index, in address order, then the CNT_KIND block
  localparam int CNT_STARTS = 0;
  localparam int CNT_WIN_DROP = 1;
  localparam int CNT_START_DROP = 2;
  localparam int CNT_RES_DROP = 3;
  localparam int CNT_RX_BREAK = 4;
  localparam int CNT_ORPHAN = 5;
  localparam int CNT_RESULTS = 6;
  localparam int CNT_ECC_CORR = 7;
  localparam int CNT_ECC_UNCORR = 8;
  localparam int CNT_COMMIT = 9;
  localparam int CNT_REVERT = 10;
  localparam int CNT_REFUSED = 11;
  localparam int LOW_COUNT = 12;
  localparam int CNT_KIND0 = LOW_COUNT;
  localparam int COUNTER_COUNT = LOW_COUNT + KIND_COUNT;

  localparam logic [WORD_BITS-1:0] WORD_CNT0 = 10'h020;
  localparam logic [WORD_BITS-1:0] WORD_ECC_LOG = 10'h02C;
  localparam logic [WORD_BITS-1:0] WORD_KIND0 = 10'h030;
  localparam int INDEX_BITS = $clog2(COUNTER_COUNT);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  nwl_rx_evt_t                                    rx_evt_r;
  logic         [             1:0]                res_drop_r;
  logic         [             1:0]                res_valid_r;
  logic                                           res_ready_r;
  logic         [             1:0]                res_taken;
  logic         [             1:0][KIND_BITS-1:0] res_kind_r;
  logic                                           accept_commit_r;
  logic                                           accept_revert_r;
  logic                                           refuse_r;
  logic         [SOURCE_COUNT-1:0]                corr_r;
  logic         [SOURCE_COUNT-1:0]                uncorr_r;

  logic         [SOURCE_COUNT-1:0]                corr;
  logic         [SOURCE_COUNT-1:0]                uncorr;
  logic         [    INC_BITS-1:0]                inc             [COUNTER_COUNT];
  logic         [    REG_BITS-1:0]                cnt_r           [COUNTER_COUNT];

  logic                                           tbl_corr;
  logic                                           tbl_uncorr;
  logic                                           log_found;
  nwl_ecc_log_t                                   log_event;
  nwl_ecc_log_t                                   log_base;
  nwl_ecc_log_t                                   log_nxt;
  nwl_ecc_log_t                                   log_r;

  logic                                           low_hit;
  logic                                           kind_hit;
  logic         [  INDEX_BITS-1:0]                rd_index;

  // ===========================================================================
  // Error events
  // ===========================================================================
  // A read with both kinds of chunk error counts as uncorrectable only
  always_comb begin
    for (int step = 0; step < STEP_COUNT; step++) begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        corr[step*ENGINE_COUNT+engine] = i_ecc_evt[step][engine].corrected
                                       && !i_ecc_evt[step][engine].uncorrectable;
        uncorr[step*ENGINE_COUNT+engine] = i_ecc_evt[step][engine].uncorrectable;
      end
    end
  end

  assign tbl_corr     = i_tbl_ecc_valid && i_tbl_ecc.corrected && !i_tbl_ecc.uncorrectable;
  assign tbl_uncorr   = i_tbl_ecc_valid && i_tbl_ecc.uncorrectable;
  assign o_ecc_corr   = |corr || tbl_corr;
  assign o_ecc_uncorr = |uncorr || tbl_uncorr;

  // ===========================================================================
  // Error log
  // ===========================================================================
  // First error of the cycle: traffic reads by step, engine 0 first, then
  // the table read
  always_comb begin
    log_found = 1'b0;
    log_event = '0;
    for (int step = 0; step < STEP_COUNT; step++) begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        if (!log_found && (corr[step*ENGINE_COUNT+engine] || uncorr[step*ENGINE_COUNT+engine]))
        begin
          log_found               = 1'b1;
          log_event.valid         = 1'b1;
          log_event.uncorrectable = i_ecc_evt[step][engine].uncorrectable;
          log_event.table_read    = 1'b0;
          log_event.engine        = 1'(engine);
          log_event.bank          = i_ecc_evt[step][engine].bank;
          log_event.step          = STEP_BITS'(step);
          log_event.index         = i_ecc_evt[step][engine].index;
          log_event.chunk         = i_ecc_evt[step][engine].chunk;
        end
      end
    end
    if (!log_found && (tbl_corr || tbl_uncorr)) begin
      log_found               = 1'b1;
      log_event.valid         = 1'b1;
      log_event.uncorrectable = i_tbl_ecc.uncorrectable;
      log_event.table_read    = 1'b1;
      log_event.engine        = 1'b0;
      log_event.bank          = i_tbl_ecc.bank;
      log_event.step          = i_tbl_step;
      log_event.index         = i_tbl_ecc.index;
      log_event.chunk         = i_tbl_ecc.chunk;
    end
  end

  // An error in the cycle of a clearing write is kept
  assign log_base  = i_log_clear ? '0 : log_r;
  assign log_nxt   = (!log_base.valid && log_found) ? log_event : log_base;

  // ===========================================================================
  // Increments
  // ===========================================================================
  // Every event is registered on entry, so the result handshake and the
  // strobe inputs reach flops only, and the sums run from flops.
  assign res_taken = res_valid_r & {2{res_ready_r}};

  always_comb begin
    for (int counter = 0; counter < COUNTER_COUNT; counter++) begin
      inc[counter] = '0;
    end
    inc[CNT_STARTS]     = INC_BITS'(rx_evt_r.starts);
    inc[CNT_WIN_DROP]   = INC_BITS'(rx_evt_r.fifo_drop);
    inc[CNT_START_DROP] = INC_BITS'(rx_evt_r.start_drop);
    inc[CNT_RES_DROP]   = INC_BITS'(res_drop_r);
    inc[CNT_RX_BREAK]   = INC_BITS'(rx_evt_r.open_start) + INC_BITS'(rx_evt_r.wait_timeout);
    inc[CNT_ORPHAN]     = INC_BITS'(rx_evt_r.orphan);
    inc[CNT_RESULTS]    = INC_BITS'(res_taken[0]) + INC_BITS'(res_taken[1]);
    inc[CNT_COMMIT]     = INC_BITS'(accept_commit_r);
    inc[CNT_REVERT]     = INC_BITS'(accept_revert_r);
    inc[CNT_REFUSED]    = INC_BITS'(refuse_r);
    for (int source = 0; source < SOURCE_COUNT; source++) begin
      inc[CNT_ECC_CORR]   = inc[CNT_ECC_CORR] + INC_BITS'(corr_r[source]);
      inc[CNT_ECC_UNCORR] = inc[CNT_ECC_UNCORR] + INC_BITS'(uncorr_r[source]);
    end
    for (int lane = 0; lane < 2; lane++) begin
      for (int kind = 0; kind < KIND_COUNT; kind++) begin
        if (res_taken[lane] && (res_kind_r[lane] == KIND_BITS'(kind))) begin
          inc[CNT_KIND0+kind] = inc[CNT_KIND0+kind] + INC_BITS'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_evt_r        <= '0;
      res_drop_r      <= '0;
      res_valid_r     <= '0;
      res_ready_r     <= 1'b0;
      res_kind_r      <= '0;
      accept_commit_r <= 1'b0;
      accept_revert_r <= 1'b0;
      refuse_r        <= 1'b0;
      corr_r          <= '0;
      uncorr_r        <= '0;
      log_r           <= '0;
      for (int counter = 0; counter < COUNTER_COUNT; counter++) begin
        cnt_r[counter] <= '0;
      end
    end else begin
      rx_evt_r        <= i_rx_evt;
      res_drop_r      <= i_res_drop;
      res_valid_r     <= i_res_valid;
      res_ready_r     <= i_res_ready;
      res_kind_r      <= i_res_kind;
      accept_commit_r <= i_accept_commit;
      accept_revert_r <= i_accept_revert;
      refuse_r        <= i_refuse;
      corr_r          <= corr;
      uncorr_r        <= uncorr;
      log_r           <= log_nxt;
      for (int counter = 0; counter < COUNTER_COUNT; counter++) begin
        cnt_r[counter] <= cnt_r[counter] + REG_BITS'(inc[counter]);
      end
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  assign low_hit = (i_rd_word >= WORD_CNT0) && (i_rd_word < WORD_CNT0 + WORD_BITS'(LOW_COUNT));
  assign kind_hit = (i_rd_word >= WORD_KIND0) && (i_rd_word < WORD_KIND0 + WORD_BITS'(KIND_COUNT));
  assign rd_index = kind_hit ? INDEX_BITS'(i_rd_word - WORD_KIND0 + WORD_BITS'(CNT_KIND0))
                             : INDEX_BITS'(i_rd_word - WORD_CNT0);

  always_comb begin
    o_rd_hit  = 1'b1;
    o_rd_data = '0;
    if (low_hit || kind_hit) begin
      o_rd_data = cnt_r[rd_index];
    end else if (i_rd_word == WORD_ECC_LOG) begin
      o_rd_data = REG_BITS'(log_r);
    end else begin
      o_rd_hit = 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [REG_BITS-1:0] kind_total;

  always_comb begin
    kind_total = '0;
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      kind_total = kind_total + cnt_r[CNT_KIND0+kind];
    end
  end

  a_kind_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kind_total == cnt_r[CNT_RESULTS]);

  a_kind_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_res_valid) |-> ((!i_res_valid[0] || (int'(i_res_kind[0]) < KIND_COUNT))
                     && (!i_res_valid[1] || (int'(i_res_kind[1]) < KIND_COUNT))));

  a_log_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (log_r.valid && !i_log_clear) |=> $stable(
      log_r
  ));

  a_log_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_r.zero == '0);

  a_log_table_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_r.table_read |-> !log_r.engine);

  a_strobe_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_accept_commit, i_accept_revert, i_refuse}
  ));

  c_two_results :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_res_valid == 2'b11) && i_res_ready);

  c_log_clear_with_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_log_clear && log_found);

  c_errors_in_one_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !$onehot0(
      {corr, uncorr, tbl_corr, tbl_uncorr}
  ));
`endif

endmodule
