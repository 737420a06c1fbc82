// Next beat address of an AXI burst, in the low address bits that select byte lanes.
//
// Function: from the low LO_W bits of a beat address, gives the address after one step of
// 2**step_log bytes: the address is aligned down to the step, the step is added, and only the
// bits set in wrap_mask take the sum (all ones: INCR; wrap boundary minus one: WRAP; zero: the
// address stays, FIXED). win_end is high when the step reaches the end of the naturally aligned
// window of 2**win_log bytes (win_log <= LO_W), i.e. the beat is the last one of its window.
// The caller keeps the address register; this block is combinational.
// Latency: none. Handshakes: none.
module bsn_axi_addr_step #(
    parameter int unsigned LO_W = 4
) (
    // Current beat
    input  logic [LO_W-1:0] addr,       // low bits of the beat address
    input  logic [     2:0] step_log,   // log2 of the step in bytes
    input  logic [LO_W-1:0] wrap_mask,  // bits that advance with the step
    input  logic [     2:0] win_log,    // log2 of the window whose end is detected
    // Result
    output logic [LO_W-1:0] next_addr,  // low bits of the next beat address
    output logic            win_end     // this beat ends its window
);

  if ((LO_W < 1) || (LO_W > 7)) begin : g_bad_lo_w
    $error("bsn_axi_addr_step: LO_W must be 1 to 7");
  end

  // One bit more than the address, so that the step of a whole window (2**LO_W) shows as the
  // carry and the low bits read zero.
  localparam int unsigned SumW = LO_W + 1;

  typedef logic [SumW-1:0] sum_t;

  sum_t step_mask;
  sum_t win_mask;
  sum_t aligned;
  sum_t sum;

  assign step_mask = (sum_t'(1) << step_log) - sum_t'(1);
  assign win_mask  = (sum_t'(1) << win_log) - sum_t'(1);
  assign aligned   = {1'b0, addr} & ~step_mask;
  assign sum       = aligned + (step_mask + sum_t'(1));
  assign win_end   = (sum & win_mask) == '0;
  assign next_addr = (addr & ~wrap_mask) | (sum[LO_W-1:0] & wrap_mask);

endmodule
