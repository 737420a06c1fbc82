// Simulation model of the ASAP7 platform's fakeregfile_128x64 register-file macro.
//
// Function: 128 words of 64 bits, one write port (wclk) and one read port (rclk), with the
// port names of the platform's liberty and LEF views. A write with wen_in stores the bits of
// wdata_in whose wmask_in bit is high. A read with ren_in loads rdata_out on the next rclk edge.
// Latency: one rclk cycle from ren_in to rdata_out.
// Hazards, modelled pessimistically so that a wrapper that relies on them fails in simulation:
// rdata_out is loaded with random data on every rclk edge without ren_in (the macro is not
// specified to hold it), and a read of the word written on the same edge returns random data.
// Reset: none; the array powers up random under Verilator's random initialization.
// This model is for simulation only; synthesis uses the macro's liberty and LEF views.
module fakeregfile_128x64 (
    // Read port
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    // Write port
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 128;
  localparam int unsigned Bits = 64;

  logic [Bits-1:0] mem_q[Words];

  // Random word, wider than 32 bits.
  function automatic logic [Bits-1:0] random_word();
    logic [Bits-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < Bits; i += 32) begin
      word = (word << 32) | Bits'($urandom());
    end
    return word;
  endfunction

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The wrapper drives both clocks from one clock, so the read and the write of one edge are
  // compared here to model the undefined read-during-write case.
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= random_word();
    end else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out <= random_word();
    end else begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
