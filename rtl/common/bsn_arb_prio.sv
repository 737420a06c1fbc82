// Combinational arbiter with an external priority position.
//
// Function: grants the first request found when searching upward from the position given by the
// one-hot vector prio, wrapping from N-1 to 0. prio of zero searches from position 0; a prio with
// several bits set searches from its lowest set bit.
// Latency: combinational, no clock.
// Handshakes: gnt is one-hot or zero, and zero only when req is zero.
// Implementation: thermometer mask. prio_mask = prefix OR of prio (every position at or above the
// priority position); the requests under the mask are searched first, and when none is set the
// whole request vector is searched from position 0, which covers the wrapped part. Each prefix
// OR is a log2(N)-level shift-and-OR network (Kogge-Stone form), and the two first-one searches
// run in parallel, so the depth is about 2*log2(N)+2 gates, with no carry chain.
module bsn_arb_prio #(
    parameter int unsigned N = 4
) (
    // Request vector, one bit per requester
    input  logic [N-1:0] req,
    // Priority position, one-hot (zero means position 0)
    input  logic [N-1:0] prio,
    // Grant vector, one-hot or zero
    output logic [N-1:0] gnt
);

  if (N < 1) begin : g_bad_n
    $error("bsn_arb_prio: N must be at least 1");
  end

  // Prefix OR toward the MSB: result bit i is the OR of vec[i:0]. The loop runs log2(N) times
  // over constant shift distances, so it unrolls into a log-depth network.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] vec);
    logic [N-1:0] acc;
    acc = vec;
    for (int unsigned shift_dist = 1; shift_dist < N; shift_dist = shift_dist * 2) begin
      acc = acc | (acc << shift_dist);
    end
    return acc;
  endfunction

  if (N == 1) begin : g_single
    // One requester: no search; the priority input has no effect.
    logic unused_prio;
    assign unused_prio = prio[0];
    assign gnt         = req;
  end else begin : g_search
    logic [N-1:0] prio_mask;
    logic [N-1:0] req_masked;
    logic [N-1:0] gnt_masked;
    logic [N-1:0] gnt_unmasked;

    // Lowest set bit: a bit survives when no lower bit is set.
    assign prio_mask    = prefix_or(prio);
    assign req_masked   = req & prio_mask;
    assign gnt_masked   = req_masked & ~(prefix_or(req_masked) << 1);
    assign gnt_unmasked = req & ~(prefix_or(req) << 1);

    // A request at or above the priority position wins over the wrapped search.
    assign gnt          = (req_masked != '0) ? gnt_masked : gnt_unmasked;
  end

endmodule
