// Two-port (one read, one write) synchronous RAM, behavioral simulation model.
//
// Function: DEPTH words of WIDTH bits with a write port and a read port on one clock.
// Latency: read data appears on rd_data one clk cycle after rd_en; rd_data holds its value in
// every cycle without rd_en.
// Hazards: a read of the address written in the same cycle returns the old word in this model,
// but is undefined in the macros of the technology wrappers, so users must not rely on it.
// Reset: none. The array and rd_data are unknown after power-up; users must not read a word
// before writing it. An address at or beyond DEPTH is illegal.
// Implementation: this file is the simulation model; synthesis uses the technology wrapper of
// the same name (ASAP7: flops up to 4,096 bits, register-file macros above).
module bsn_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    // Clock
    input  logic                     clk,
    // Write port
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    // Read port
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("bsn_ram_1r1w: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q     [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  // Nonblocking assignments: a read in the cycle of a write to the same address takes the old
  // word.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem_q[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
