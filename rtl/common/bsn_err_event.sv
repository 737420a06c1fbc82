// bsn_err_event: registered error event of a detecting unit (error-protection document, error
// log): a one-cycle pulse with the information (a VC, a class) that the unit gives with it.
// Function: valid is fire delayed by one cycle; info_q holds the info of the last fire (taken
// only with fire, so it changes only with an event and needs no reset). The event ports of every
// detecting unit go through this cell, so that all events reach the log one cycle after their
// detection and from a flop.
// Latency: one cycle. Handshakes: none (fire is a pulse per event, no backpressure).
module bsn_err_event #(
    parameter int unsigned INFO_W = 1  // bits of the information given with an event
) (
    // Clock and synchronous reset
    input  logic              clk,
    input  logic              rst,
    // Detection of this cycle and its information
    input  logic              fire,
    input  logic [INFO_W-1:0] info,
    // Registered event
    output logic              valid,
    output logic [INFO_W-1:0] info_q
);

  if (INFO_W < 1) begin : g_bad_info_w
    $error("bsn_err_event: INFO_W must be at least 1");
  end

  logic              valid_q;
  logic [INFO_W-1:0] info_r;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      info_r <= info;
    end
  end

  assign valid  = valid_q;
  assign info_q = info_r;

endmodule
