// Formal wrapper of bsn_arb_prio (combinational, proved for all inputs).
//
// Free inputs: req and prio, any values (prio one-hot, zero, or with several bits set, which the
// cell specifies as a search from the lowest set bit). Properties: gnt is one-hot or zero; gnt is
// a subset of req; gnt is non-zero when req is non-zero; gnt is the first request at or after
// the priority position, wrapping (reference: a linear search written here from the
// specification, independent of the cell's mask network).
module bsn_arb_prio_formal #(
    parameter int unsigned N = 5
) (
    input logic [N-1:0] req,
    input logic [N-1:0] prio
);

  logic [N-1:0] gnt;

  bsn_arb_prio #(
      .N(N)
  ) u_dut (
      .req (req),
      .prio(prio),
      .gnt (gnt)
  );

  // One-hot or zero (read_slang has no $onehot0).
  function automatic bit onehot0(input logic [N-1:0] vec);
    return (vec & (vec - N'(1))) == '0;
  endfunction

  // Priority position as an index: the lowest set bit of prio, position 0 when prio is zero.
  function automatic int unsigned prio_index(input logic [N-1:0] vec);
    int unsigned idx;
    idx = 0;
    for (int i = N - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = i;
      end
    end
    return idx;
  endfunction

  // Expected grant: the first set request at positions start, start+1, ... wrapping.
  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] r, input int unsigned start);
    logic        [N-1:0] result;
    bit                  found;
    int unsigned         pos;
    result = '0;
    found  = 1'b0;
    for (int unsigned k = 0; k < N; k++) begin
      pos = (start + k < N) ? start + k : start + k - N;
      if (!found && r[pos]) begin
        result[pos] = 1'b1;
        found       = 1'b1;
      end
    end
    return result;
  endfunction

  always_comb begin
    assert (onehot0(gnt));
    assert ((gnt & ~req) == '0);
    assert ((req == '0) || (gnt != '0));
    assert (gnt == expected_grant(req, prio_index(prio)));
  end

endmodule
