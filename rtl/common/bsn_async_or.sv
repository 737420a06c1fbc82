// bsn_async_or: OR of request levels from several clock domains, for an asynchronous output.
// Function: y is high while any bit of a is high. The inputs are levels launched by registers of
// unrelated clocks (or none, while a clock is stopped); y belongs to no clock and its receiver
// synchronizes it.
// Hazard: y may glitch when one input falls as another rises, and changes at any time relative
// to every clock; it is meant only for a level that the receiver takes through its own
// synchronizer and that tolerates a short pulse (AMBA Low Power Interface Specification,
// Q-Channel: QACTIVE may be driven asynchronously and combined from several sources). Never
// register y in one of the inputs' domains without a synchronizer.
// Latency: combinational (gate delay only). Handshakes: none.
module bsn_async_or #(
    parameter int unsigned WIDTH = 2
) (
    // Request levels, each from its own domain
    input  logic [WIDTH-1:0] a,
    // Their OR, asynchronous
    output logic             y
);

  if (WIDTH < 1) begin : g_bad_width
    $error("bsn_async_or: WIDTH must be at least 1");
  end

  assign y = |a;

endmodule
