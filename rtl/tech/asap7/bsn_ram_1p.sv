// Single-port synchronous RAM, ASAP7 technology wrapper (synthesis only).
//
// Function and ports as the behavioral bsn_ram_1p: en && we writes, en && !we reads; read data
// one clk cycle later, held in every cycle without a read; no reset.
// Implementation: the ASAP7 bsn_ram_1r1w with both of its ports driven from the one address:
// flops up to 4,096 bits, the platform's 1R1W register-file macros above (the platform's
// one-port macros have no size that fits better). A write and a read never happen in the same
// cycle, so the macros' undefined read-during-write case cannot arise.
// Latency: one cycle.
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

  bsn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (en && we),
      .wr_addr(addr),
      .wr_data(wdata),
      .rd_en  (en && !we),
      .rd_addr(addr),
      .rd_data(rdata)
  );

endmodule
