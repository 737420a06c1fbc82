// Bound checker of bsn_arb_prio (bound into every instance by bsn_common_bind.sv).
//
// The cell has no clock, so the properties are deferred immediate assertions evaluated whenever
// the inputs change: gnt is one-hot or zero, a subset of req, non-zero when req is non-zero, and
// the first request at or after the priority position (the lowest set bit of prio, position 0
// when prio is zero), wrapping (linear reference search). The properties hold for any input values, including the unknown
// values of registers before reset, so they need no reset qualification.
module bsn_arb_prio_chk #(
    parameter int unsigned N = 4
) (
    input logic [N-1:0] req,
    input logic [N-1:0] prio,
    input logic [N-1:0] gnt
);

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] r, input logic [N-1:0] p);
    logic        [N-1:0] result;
    int unsigned         start;
    int unsigned         pos;
    bit                  found;
    start = 0;
    for (int i = N - 1; i >= 0; i--) begin
      if (p[i]) begin
        start = i;
      end
    end
    result = '0;
    found  = 1'b0;
    for (int unsigned k = 0; k < N; k++) begin
      pos = (start + k) % N;
      if (!found && r[pos]) begin
        result[pos] = 1'b1;
        found       = 1'b1;
      end
    end
    return result;
  endfunction

  always_comb begin
    a_gnt_onehot0 :
    assert final ($onehot0(gnt))
    else $error("bsn_arb_prio_chk: more than one grant");
    a_gnt_subset :
    assert final ((gnt & ~req) == '0)
    else $error("bsn_arb_prio_chk: grant without request");
    a_gnt_some :
    assert final ((req == '0) || (gnt != '0))
    else $error("bsn_arb_prio_chk: requests but no grant");
    a_gnt_first :
    assert final (gnt == expected_grant(req, prio))
    else $error("bsn_arb_prio_chk: grant is not the first request from the priority position");
  end

endmodule
