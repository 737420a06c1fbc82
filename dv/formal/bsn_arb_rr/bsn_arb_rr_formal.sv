// Formal wrapper of bsn_arb_rr.
//
// Free inputs: rst, req, update; rst is assumed high in the first cycle. A reference pointer
// (an index, kept here from the specification: reset to 0, moved to one past the grant when
// update is high and the grant is non-zero) gives the expected grant. Properties: gnt is one-hot
// or zero, a subset of req, non-zero when req is non-zero, and equal to the first request at or
// after the reference pointer, wrapping; the cell's pointer register (read by hierarchical
// reference) is one-hot. Fairness: per requester, a counter of the update cycles
// in which its request was high and lost (cleared when the request is low or granted with
// update) never reaches N, so a request held high is granted within N update cycles.
module bsn_arb_rr_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic         update
);

  localparam int unsigned IdxW = $clog2(N);
  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0] gnt;

  bsn_arb_rr #(
      .N(N)
  ) u_dut (
      .clk   (clk),
      .rst   (rst),
      .req   (req),
      .update(update),
      .gnt   (gnt)
  );

  function automatic bit onehot0(input logic [N-1:0] vec);
    return (vec & (vec - N'(1))) == '0;
  endfunction

  function automatic logic [IdxW-1:0] grant_index(input logic [N-1:0] vec);
    logic [IdxW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (vec[i]) begin
        idx = IdxW'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] r,
                                                  input logic [IdxW-1:0] start);
    logic        [N-1:0] result;
    bit                  found;
    int unsigned         pos;
    result = '0;
    found  = 1'b0;
    for (int unsigned k = 0; k < N; k++) begin
      pos = (int'(start) + k < N) ? int'(start) + k : int'(start) + k - N;
      if (!found && r[pos]) begin
        result[pos] = 1'b1;
        found       = 1'b1;
      end
    end
    return result;
  endfunction

  logic             f_past_valid = 1'b0;
  logic [ IdxW-1:0] ref_ptr;
  logic [WaitW-1:0] wait_cnt            [N];

  always_ff @(posedge clk) begin
    f_past_valid <= 1'b1;
  end

  // Reference pointer.
  always_ff @(posedge clk) begin
    if (rst) begin
      ref_ptr <= '0;
    end else if (update && (req != '0)) begin
      ref_ptr <= (int'(grant_index(expected_grant(req, ref_ptr))) == N - 1) ? '0 :
          grant_index(expected_grant(req, ref_ptr)) + IdxW'(1);
    end
  end

  // Lost update cycles per requester.
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk) begin
      if (rst || !req[i]) begin
        wait_cnt[i] <= '0;
      end else if (update) begin
        wait_cnt[i] <= gnt[i] ? '0 : wait_cnt[i] + WaitW'(1);
      end
    end

    always_comb begin
      if (f_past_valid) begin
        assert (wait_cnt[i] < WaitW'(N));
      end
    end
  end

  always_comb begin
    if (!f_past_valid) begin
      assume (rst);
    end
    if (f_past_valid) begin
      assert (onehot0(gnt));
      assert ((gnt & ~req) == '0);
      assert ((req == '0) || (gnt != '0));
      assert (gnt == expected_grant(req, ref_ptr));
      assert ((u_dut.ptr_q != '0) && onehot0(u_dut.ptr_q));
    end
  end

endmodule
