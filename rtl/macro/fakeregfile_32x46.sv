// =============================================================================
// fakeregfile_32x46.sv : Simulation model of the ASAP7 fakeregfile_32x46 macro
// =============================================================================

// Port names follow the PDK macro, so the model replaces it pin for pin. The
// Liberty file gives the read data only as a rising-edge arc of rclk and no
// function, so enables and mask bits are taken as active high and the model
// defines the least it can. The read data is valid after a clock edge with
// ren_in high and X after any other edge, and a read of the word written at
// the same edge is X. The array is written from a plain always block, because
// the wrapper backdoor also writes it from its own process.
module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  localparam int DEPTH = 32;

  logic [45:0] mem_r[DEPTH];

  // Write port
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // Read port. The collision check samples the write port at rclk, which
  // assumes that both ports run on one clock.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // ===========================================================================
  // Test backdoor
  // ===========================================================================
  function automatic void backdoor_flip(input int addr, input int bit_index);
    mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
  endfunction

endmodule
