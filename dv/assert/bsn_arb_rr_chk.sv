// Bound checker of bsn_arb_rr (bound into every instance by bsn_common_bind.sv).
//
// Cell: gnt is one-hot or zero, a subset of req, non-zero when req is non-zero, and the first
// request at or after a reference pointer (reset to 0, moved one past the grant when update is
// high); the pointer register is one-hot. Fairness: per requester, the number of update cycles
// in which its request was high and not granted (cleared when the request drops or is granted
// with update) stays below N. Checks start after the first reset and are off while rst is high.
module bsn_arb_rr_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic         update,
    input logic [N-1:0] gnt,
    input logic [N-1:0] ptr_q
);

  bit                  reset_seen;
  int unsigned         ref_ptr;
  int unsigned         wait_cnt   [N];
  logic        [N-1:0] ref_gnt;
  bit                  wait_ok;

  initial reset_seen = 1'b0;

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] r, input int unsigned start);
    logic        [N-1:0] result;
    int unsigned         pos;
    bit                  found;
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
    ref_gnt = expected_grant(req, ref_ptr);
    wait_ok = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      if (wait_cnt[i] >= N) begin
        wait_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      ref_ptr    <= 0;
      for (int unsigned i = 0; i < N; i++) begin
        wait_cnt[i] <= 0;
      end
    end else begin
      if (update && (req != '0)) begin
        for (int unsigned i = 0; i < N; i++) begin
          if (ref_gnt[i]) begin
            ref_ptr <= (i + 1) % N;
          end
        end
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i] || (update && gnt[i])) begin
          wait_cnt[i] <= 0;
        end else if (update) begin
          wait_cnt[i] <= wait_cnt[i] + 1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_gnt_onehot0 :
  assert property ($onehot0(gnt))
  else $error("bsn_arb_rr_chk: more than one grant");
  a_gnt_subset :
  assert property ((gnt & ~req) == '0)
  else $error("bsn_arb_rr_chk: grant without request");
  a_gnt_some :
  assert property ((req == '0) || (gnt != '0))
  else $error("bsn_arb_rr_chk: requests but no grant");
  a_gnt_ref :
  assert property (gnt == ref_gnt)
  else $error("bsn_arb_rr_chk: grant differs from the round-robin reference");
  a_ptr_onehot :
  assert property ($onehot(ptr_q))
  else $error("bsn_arb_rr_chk: pointer not one-hot");
  a_fair :
  assert property (wait_ok)
  else $error("bsn_arb_rr_chk: a request lost N update cycles in a row");

endmodule
