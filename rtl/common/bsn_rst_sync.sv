// Reset synchronizer.
//
// Function: turns the external asynchronous active-low reset rst_n_in into the active-high reset
// rst, synchronous to clk. rst_n_in is shifted through a bsn_sync_2ff of STAGES flops (the
// synchronizer's own reset is tied off: its flops hold whatever rst_n_in shifted in, so the cell
// needs no reset of its own) and rst is the inverted output of the last stage.
// Latency: rst rises within STAGES clk cycles of rst_n_in falling and falls STAGES cycles after
// rst_n_in rises (plus up to one cycle of sampling uncertainty either way).
// Hazards: all flops of the design use synchronous reset, so clk must run while rst_n_in is low,
// for at least STAGES cycles plus the longest reset that the domain's logic needs; after power-up
// rst is unknown until STAGES clk cycles have passed with rst_n_in low. Assertion is synchronous
// too (no asynchronous path into the design), so a reset pulse shorter than one clk period may be
// missed.
module bsn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    // Clock of the domain (must run during reset)
    input  logic clk,
    // External asynchronous reset, active low
    input  logic rst_n_in,
    // Reset of the domain, active high, synchronous to clk
    output logic rst
);

  if (STAGES < 2) begin : g_bad_stages
    $error("bsn_rst_sync: STAGES must be at least 2");
  end

  logic rst_n_sync;

  bsn_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk(clk),
      .rst(1'b0),
      .d  (rst_n_in),
      .q  (rst_n_sync)
  );

  assign rst = !rst_n_sync;

endmodule
