// bsn_qos_urg: urgency timer of one direction of the QoS regulator.
// Function: counts the cycles that the request at up has been held by the regulator; the count
// is cleared when the request is passed (address handshake on dn). When it reaches the applied
// bound (non-zero) the request is escalated: it leaves with the urgency AxQOS. Each escalation
// raises event for one cycle (one per request). A bound of zero turns escalation off.
// Timing: one 16-bit increment and compare from registers; held comes from the gate.
// Latency: escalated from the cycle after the bound-th held cycle. Handshakes: none.
module bsn_qos_urg
  import bsn_qos_pkg::*;
(
    // Clock and synchronous reset (agent domain)
    input  logic                       clk,
    input  logic                       rst,
    // Request at up held by the regulator this cycle; request passed this cycle
    input  logic                       held,
    input  logic                       passed,
    // Applied bound (0: off)
    input  logic [QOS_URG_BOUND_W-1:0] urg_bound,
    // Escalation state of the request at up, and the one-cycle escalation event
    output logic                       escalated,
    output logic                       event_pulse
);

  logic [QOS_URG_BOUND_W-1:0] wait_q;
  logic [QOS_URG_BOUND_W-1:0] wait_inc;
  logic [QOS_URG_BOUND_W-1:0] wait_d;
  logic                       esc_q;
  logic                       esc_d;
  logic                       reach;

  assign wait_inc    = (wait_q == '1) ? wait_q : wait_q + QOS_URG_BOUND_W'(1);
  // This held cycle is the bound-th (or later, after a commit lowered the bound).
  assign reach       = held && !esc_q && (urg_bound != '0) && (wait_inc >= urg_bound);
  assign event_pulse = reach;

  always_comb begin
    wait_d = wait_q;
    esc_d  = esc_q;
    if (passed) begin
      wait_d = '0;
      esc_d  = 1'b0;
    end else if (held) begin
      wait_d = wait_inc;
      esc_d  = esc_q || reach;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_q <= '0;
      esc_q  <= 1'b0;
    end else begin
      wait_q <= wait_d;
      esc_q  <= esc_d;
    end
  end

  // A commit that turns escalation off also drops the level of a request already escalated.
  assign escalated = esc_q && (urg_bound != '0);

endmodule
