// =============================================================================
// tb_fv_nwl_host.sv : APB host and in-flight counts for nwl_cfg
// =============================================================================

module tb_fv_nwl_host
  import nwl_pkg::*, nwl_tb_regs_pkg::*;
#(
    parameter int TABLE_STEP = -1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_pready,
    input logic [          31:0] i_prdata,
    input logic                  i_pslverr,
    input logic [EPOCH_BITS-1:0] i_epoch,

    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic        o_commit,

    output logic [  BANK_COUNT-1:0][2:0] o_inflight_inc,
    output logic [  BANK_COUNT-1:0][2:0] o_inflight_dec,
    output logic [ENGINE_COUNT-1:0]      o_exit_valid,
    output logic [ENGINE_COUNT-1:0]      o_exit_bank
);

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int FLIGHT_MAX = (1 << INFLIGHT_BITS) - 1;
  localparam int INC_LAG_MIN = STAMP_LAG - 2;
  localparam int PROGRAM_ODDS = 400;

  localparam int STATUS_COMMIT_DONE = 1;
  localparam int CHECK_BUSY = 0;
  localparam int CHECK_DONE = 1;
  localparam int COMMIT_STROBE = 8;
  localparam int CMD_BANK = 2;
  localparam int CMD_WRITE = 3;
  localparam int CMD_STEP = 4;
  localparam int CMD_INDEX = 4 + STEP_BITS;
  localparam int INDEX_BITS = TC_INDEX_BITS;

  // Entries the replacement clears: the port table, then the microcode and
  // transition entries of TABLE_STEP if it names a step
  localparam int PORT_LAST = PORT_COUNT - 1;
  localparam int UCODE_LAST = PORT_LAST + ((TABLE_STEP >= 0) ? UC_DEPTH : 0);
  localparam int ENTRY_LAST = UCODE_LAST + ((TABLE_STEP >= 0) ? TC_ENTRIES : 0);

  // ===========================================================================
  // In-flight counts
  // ===========================================================================
  int   flight     [BANK_COUNT];
  int   lag        [BANK_COUNT];
  logic lag_active;

  // Stamp lag of each bank at the coming edge, as nwl_commit keeps it. It is
  // loaded while the bank is active and counts down after, one edge behind.
  task automatic follow_lag();
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (!i_rst_n) begin
        lag[bank] = 0;
      end else if (lag_active == bank[0]) begin
        lag[bank] = STAMP_LAG;
      end else if (lag[bank] > 0) begin
        lag[bank]--;
      end
    end
    lag_active = i_epoch[0];
  endtask

  // Starts come in bursts, and every packet leaves by a drop or an exit.
  // Starts are counted into a bank only while its stamp lag is at least
  // STAMP_LAG - 2, as nwl_rx counts them. A count outside the lag would put
  // packets into a bank after a table command was accepted for it.
  task automatic drive_flight(input bit starting);
    int room[BANK_COUNT];
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      int add;
      add = starting ? int'($urandom_range(0, 7)) : 0;
      if ((flight[bank] + add > FLIGHT_MAX) || (lag[bank] < INC_LAG_MIN)) begin
        add = 0;
      end
      o_inflight_inc[bank] = 3'(add);
      room[bank] = flight[bank] + add;
      o_inflight_dec[bank] = 3'($urandom_range(0, (room[bank] > 7) ? 7 : room[bank]));
      room[bank] = room[bank] - int'(o_inflight_dec[bank]);
    end
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      int bank;
      bank = int'($urandom_range(0, 1));
      o_exit_bank[engine] = bank[0];
      o_exit_valid[engine] = (room[bank] > 0) && ($urandom_range(0, 1) != 0);
      if (o_exit_valid[engine]) begin
        room[bank]--;
      end
    end
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      flight[bank] = room[bank];
    end
  endtask

  // ===========================================================================
  // Replacement program
  // ===========================================================================
  // A replacement waits for the shadow bank to drain, clears the staging
  // words and the entries above, checks the bank, then writes the check CRC,
  // arms and strobes. Cleared entries pass the check. A revert arms and
  // strobes at once, in a drain too. Between programs the transfers are
  // random.
  typedef enum int {
    PROGRAM_OFF,
    PROGRAM_DRAIN,
    PROGRAM_DATA,
    PROGRAM_ENTRY,
    PROGRAM_CHECK,
    PROGRAM_CHECK_WAIT,
    PROGRAM_CRC_READ,
    PROGRAM_CRC_WRITE,
    PROGRAM_ARM,
    PROGRAM_STROBE
  } program_e;

  program_e                program_step;
  int                      program_word;
  int                      program_entry;
  logic     [         1:0] program_action;
  logic     [CRC_BITS-1:0] program_crc;
  bit                      program_local;
  longint                  programs;
  longint                  cmd_writes;

  // One APB transfer at a time, held until ready
  logic                    apb_done;
  logic     [        31:0] apb_rdata;
  logic                    apb_error;

  always_ff @(posedge i_clk) begin
    apb_done <= o_psel && o_penable && i_pready;
    if (o_psel && o_penable && i_pready) begin
      apb_rdata <= i_prdata;
      apb_error <= i_pslverr;
    end
  end

  task automatic start_apb(input logic write, input logic [11:0] addr, input logic [31:0] data);
    o_psel   = 1'b1;
    o_pwrite = write;
    o_paddr  = addr;
    o_pwdata = data;
    o_pstrb  = 4'hF;
  endtask

  // Table write of one cleared entry to the shadow bank
  function automatic logic [31:0] entry_command(input int entry);
    logic [31:0] command;
    command = '0;
    if (entry <= PORT_LAST) begin
      command[1:0]                   = TBL_PORT;
      command[CMD_INDEX+:INDEX_BITS] = INDEX_BITS'(entry);
    end else if (entry <= UCODE_LAST) begin
      command[1:0]                   = TBL_UCODE;
      command[CMD_STEP+:STEP_BITS]   = STEP_BITS'(TABLE_STEP);
      command[CMD_INDEX+:INDEX_BITS] = INDEX_BITS'(entry - PORT_LAST - 1);
    end else begin
      command[1:0]                   = TBL_TCAM;
      command[CMD_STEP+:STEP_BITS]   = STEP_BITS'(TABLE_STEP);
      command[CMD_INDEX+:INDEX_BITS] = INDEX_BITS'(entry - UCODE_LAST - 1);
    end
    command[CMD_BANK]  = !i_epoch[0];
    command[CMD_WRITE] = 1'b1;
    return command;
  endfunction

  task automatic start_program_transfer();
    case (program_step)
      PROGRAM_DRAIN:      start_apb(1'b0, REG_STATUS, '0);
      PROGRAM_DATA:       start_apb(1'b1, REG_DATA0 + 12'(4 * program_word), '0);
      PROGRAM_ENTRY:      start_apb(1'b1, REG_CMD, entry_command(program_entry));
      PROGRAM_CHECK:      start_apb(1'b1, REG_CHECK_CTRL, 32'd1);
      PROGRAM_CHECK_WAIT: start_apb(1'b0, REG_CHECK_STATUS, '0);
      PROGRAM_CRC_READ:   start_apb(1'b0, REG_CHECK_CRC, '0);
      PROGRAM_CRC_WRITE:  start_apb(1'b1, REG_COMMIT_CRC, 32'(program_crc));
      PROGRAM_ARM:        start_apb(1'b1, REG_COMMIT_CTRL, 32'(program_action));
      default:            start_apb(1'b1, REG_COMMIT_CTRL, 32'(1) << COMMIT_STROBE);
    endcase
  endtask

  // A refused step sends the program back to the drain wait
  task automatic advance_program();
    case (program_step)
      PROGRAM_DRAIN: begin
        if (apb_rdata[STATUS_COMMIT_DONE]) begin
          program_word  = 0;
          program_entry = 0;
          program_step  = PROGRAM_DATA;
        end
      end
      PROGRAM_DATA: begin
        if (program_word == TBL_DATA_WORDS - 1) begin
          program_step = PROGRAM_ENTRY;
        end else begin
          program_word++;
        end
      end
      PROGRAM_ENTRY: begin
        if (apb_error) begin
          program_step = PROGRAM_DRAIN;
        end else if (program_entry == ENTRY_LAST) begin
          program_step = PROGRAM_CHECK;
        end else begin
          program_entry++;
        end
      end
      PROGRAM_CHECK: program_step = apb_error ? PROGRAM_DRAIN : PROGRAM_CHECK_WAIT;
      PROGRAM_CHECK_WAIT: begin
        if (apb_rdata[CHECK_DONE] && !apb_rdata[CHECK_BUSY]) begin
          program_step = PROGRAM_CRC_READ;
        end
      end
      PROGRAM_CRC_READ: begin
        program_crc  = apb_rdata[CRC_BITS-1:0];
        program_step = PROGRAM_CRC_WRITE;
      end
      PROGRAM_CRC_WRITE: program_step = PROGRAM_ARM;
      // Without a local strobe the armed action waits for i_commit
      PROGRAM_ARM: program_step = program_local ? PROGRAM_STROBE : PROGRAM_OFF;
      default: program_step = PROGRAM_OFF;
    endcase
  endtask

  // Random commands name the shadow bank and the table step more often than
  // chance would, so that some of them are accepted and reach the stage
  task automatic start_random_transfer();
    o_psel   = 1'b1;
    o_pwrite = $urandom_range(0, 1) != 0;
    o_pstrb  = 4'hF;
    o_pwdata = $urandom();
    case ($urandom_range(
        0, 3
    ))
      0:       o_paddr = REG_INFLIGHT;
      1:       o_paddr = REG_CMD;
      2:       o_paddr = REG_CTRL;
      default: o_paddr = REG_DATA0;
    endcase
    // Leave parsing off so that table commands can be accepted
    if (o_paddr == REG_CTRL) begin
      o_pwdata[0] = 1'b0;
    end
    if ((o_paddr == REG_CMD) && (TABLE_STEP >= 0) && ($urandom_range(0, 1) != 0)) begin
      o_pwdata[CMD_BANK]              = !i_epoch[0];
      o_pwdata[CMD_STEP+:STEP_BITS]   = STEP_BITS'(TABLE_STEP);
      o_pwdata[CMD_INDEX+:INDEX_BITS] = INDEX_BITS'($urandom_range(0, UC_DEPTH - 1));
    end
    if (o_pwrite && (o_paddr == REG_CMD)) begin
      cmd_writes++;
    end
  endtask

  task automatic drive_apb();
    if (o_psel && o_penable && apb_done) begin
      o_psel    = 1'b0;
      o_penable = 1'b0;
      if (program_step != PROGRAM_OFF) begin
        advance_program();
      end
    end else if (o_psel && !o_penable) begin
      o_penable = 1'b1;
    end else if (!o_psel && (program_step != PROGRAM_OFF)) begin
      start_program_transfer();
    end else if (!o_psel && ($urandom_range(0, PROGRAM_ODDS - 1) == 0)) begin
      program_action = ($urandom_range(0, 3) == 0) ? CACT_REVERT : CACT_COMMIT;
      program_step   = (program_action == CACT_REVERT) ? PROGRAM_ARM : PROGRAM_DRAIN;
      program_local  = $urandom_range(0, 1) != 0;
      programs++;
    end else if (!o_psel && ($urandom_range(0, 3) == 0)) begin
      start_random_transfer();
    end
  endtask

  // ===========================================================================
  // Steps called by the testbench at the falling edge
  // ===========================================================================
  task automatic start();
    o_psel         = 1'b0;
    o_penable      = 1'b0;
    o_pwrite       = 1'b0;
    o_paddr        = '0;
    o_pwdata       = '0;
    o_pstrb        = '0;
    o_commit       = 1'b0;
    o_inflight_inc = '0;
    o_inflight_dec = '0;
    o_exit_valid   = '0;
    o_exit_bank    = '0;
    flight         = '{0, 0};
    lag            = '{0, 0};
    lag_active     = 1'b0;
    program_step   = PROGRAM_OFF;
    program_word   = 0;
    program_entry  = 0;
    program_action = CACT_NONE;
    program_crc    = '0;
    program_local  = 1'b0;
    programs       = 0;
    cmd_writes     = 0;
  endtask

  // The counts restart from zero after reset, while APB transfers run on
  // through it
  task automatic drive(input bit reset, input bit starting);
    drive_apb();
    o_commit = $urandom_range(0, 63) == 0;
    if (reset) begin
      flight         = '{0, 0};
      o_inflight_inc = '0;
      o_inflight_dec = '0;
      o_exit_valid   = '0;
    end else begin
      drive_flight(starting);
    end
  endtask

endmodule
