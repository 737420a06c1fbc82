// Round-robin arbiter.
//
// Function: grants the first request at or after the pointer position, wrapping (bsn_arb_prio).
// When update is high and a grant is given, the pointer moves to the position after the granted
// one, so the requester just served has the lowest priority in the next arbitration.
// Latency: gnt is combinational from req and the pointer register; the pointer changes on the
// clk edge after update.
// Handshakes: gnt is one-hot or zero, zero only when req is zero. With update high in every cycle
// that a request is granted, a request held high is granted within N arbitrations.
// Reset: the pointer resets to position 0.
module bsn_arb_rr #(
    parameter int unsigned N = 4
) (
    // Clock and synchronous reset
    input  logic         clk,
    input  logic         rst,
    // Request vector
    input  logic [N-1:0] req,
    // Advance the pointer past the current grant
    input  logic         update,
    // Grant vector, one-hot or zero
    output logic [N-1:0] gnt
);

  if (N < 1) begin : g_bad_n
    $error("bsn_arb_rr: N must be at least 1");
  end

  localparam logic [N-1:0] PtrReset = N'(1);

  // One-hot pointer: the position with the highest priority.
  logic [N-1:0] ptr_q;
  logic [N-1:0] ptr_d;

  bsn_arb_prio #(
      .N(N)
  ) u_arb (
      .req (req),
      .prio(ptr_q),
      .gnt (gnt)
  );

  // The grant rotated up by one position (wrapping); it stays one-hot.
  logic [N-1:0] gnt_rotated;

  if (N == 1) begin : g_rotate_one
    assign gnt_rotated = gnt;
  end else begin : g_rotate
    assign gnt_rotated = {gnt[N-2:0], gnt[N-1]};
  end

  // Next pointer: moves past the grant only when the grant is used.
  always_comb begin
    ptr_d = ptr_q;
    if (update && (gnt != '0)) begin
      ptr_d = gnt_rotated;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ptr_q <= PtrReset;
    end else begin
      ptr_q <= ptr_d;
    end
  end

endmodule
