// bsn_clk_gate: integrated clock gate, ASAP7 technology wrapper (synthesis only).
// Function and ports as the behavioural model in rtl/common: gclk follows clk while en or
// test_en, latched in the low phase of clk, is high. Implementation: the platform's
// latch-based integrated clock-gate cell ICGx1_ASAP7_75t_R (ENA functional enable, SE scan
// enable, CLK in, GCLK out).
// Latency: the enable takes effect at the next rising edge of clk. Handshakes: none.
module bsn_clk_gate (
    // Clock in
    input  logic clk,
    // Enable (functional) and scan enable; either one passes the clock
    input  logic en,
    input  logic test_en,
    // Gated clock out
    output logic gclk
);

  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(gclk),
      .ENA (en),
      .SE  (test_en),
      .CLK (clk)
  );

endmodule
