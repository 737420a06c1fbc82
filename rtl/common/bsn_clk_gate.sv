// bsn_clk_gate: integrated clock gate, behavioural model for simulation.
// Function: gclk follows clk while the enable, latched during the low phase of clk, is high;
// gclk stays low otherwise. test_en forces the clock on (scan). The enable is sampled through a
// latch that is transparent while clk is low, so a change of en in the high phase never cuts a
// gclk pulse short: the cell is glitch-free for any en that settles before the rising edge.
// Latency: the enable takes effect at the next rising edge of clk.
// Handshakes: none. The ASAP7 wrapper (rtl/tech/asap7) instantiates the platform's ICG cell;
// this model is the simulation view and is never synthesized.
module bsn_clk_gate (
    // Clock in
    input  logic clk,
    // Enable (functional) and scan enable; either one passes the clock
    input  logic en,
    input  logic test_en,
    // Gated clock out
    output logic gclk
);

  logic en_latched;

  // Latch transparent while clk is low: the enable seen by the and-gate is the value of the
  // enable at the rising edge, held through the high phase.
  always_latch begin
    if (!clk) en_latched = en || test_en;
  end

  assign gclk = clk && en_latched;

endmodule
