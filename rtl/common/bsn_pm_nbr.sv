// bsn_pm_nbr: transmitter side of the sleep/wake handshake of one link (a router output port or
// an NI's injection link), on the ungated noc_clk.
// Function: hold is the registered sleep_req of the receiver; while it is high the transmitter
// masks its stored credits of the link, so it sends nothing toward the receiver. sleep_ack rises
// in the cycle after a cycle with sleep_req and hold high and no committed flit (link_valid) in
// that cycle or the one before (so a link register behind it is empty too); it
// falls in the cycle after sleep_req falls. wake is high in the cycle after a cycle with
// sleep_req high and a flit waiting for the link.
// Latency: every output is a register: hold one cycle after sleep_req, sleep_ack at the
// earliest two cycles after sleep_req, wake one cycle after want.
// Handshakes: four-phase sleep_req / sleep_ack (bsn_pm_if); the receiver gates its clock only
// with sleep_ack high, and withdraws sleep_req before it accepts flits again.
module bsn_pm_nbr (
    // Clock (ungated noc_clk) and synchronous reset
    input  logic clk,
    input  logic rst,
    // Handshake of the link (bsn_pm_if, transmitter side)
    input  logic sleep_req,
    output logic sleep_ack,
    output logic wake,
    // Transmitter status: a flit committed toward the receiver and not yet behind the output
    // register (a router: switch traversal or output register; an NI: its output register),
    // and a flit waiting to be sent on the link
    input  logic link_valid,
    input  logic want,
    // Credit mask of the link: no flit is sent while high
    output logic hold
);

  logic hold_q;
  logic busy_q;
  logic ack_q;
  logic wake_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_q <= 1'b0;
      busy_q <= 1'b0;
      ack_q  <= 1'b0;
      wake_q <= 1'b0;
    end else begin
      hold_q <= sleep_req;
      busy_q <= link_valid;
      ack_q  <= sleep_req && hold_q && !link_valid && !busy_q;
      wake_q <= sleep_req && want;
    end
  end

  assign hold      = hold_q;
  assign sleep_ack = ack_q;
  assign wake      = wake_q;

endmodule
