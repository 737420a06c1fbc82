// Single-port synchronous RAM, behavioral simulation model.
//
// Function: DEPTH words of WIDTH bits with one address port. en && we writes wdata at addr;
// en && !we reads addr.
// Latency: read data appears on rdata one clk cycle after the read; rdata holds its value in
// every cycle without a read (including write cycles).
// Reset: none. The array and rdata are unknown after power-up; users must not read a word before
// writing it. An address at or beyond DEPTH is illegal.
// Implementation: this file is the simulation model; synthesis uses the technology wrapper of
// the same name (ASAP7: flops up to 4,096 bits, register-file macros above).
module bsn_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    // Clock
    input  logic                     clk,
    // Access port
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("bsn_ram_1p: DEPTH must be at least 2");
  end

  logic [WIDTH-1:0] mem_q   [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem_q[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= mem_q[addr];
    end
  end

  assign rdata = rdata_q;

endmodule
