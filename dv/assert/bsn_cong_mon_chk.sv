// Bound checker of bsn_cong_mon (bound into every instance by bsn_router_bind.sv).
//
// Credits: at most one returned credit per cycle (crd_ret one-hot or zero).
// Stamp FIFOs: a reference count per VC of the stamps pushed and not yet popped; a take never
// pushes into a full FIFO (unless a return pops it in the same cycle) and a return never finds
// an empty one (after a common reset every returned credit was taken before).
// Interval: a reference queue of stamps per VC; the interval registered after a return equals
// (ts - oldest stamp) mod 2**CONG_TS_W saturated at 2**CONG_W - 1.
// Window: the held sum equals the sum of the window contents in every cycle.
// Value: the congestion value equals (sum >> CONG_WINDOW_LOG2) - cong_base of the previous
// cycle, or zero when the average was not larger than the base.
// Checks start after the first reset and are off while rst is high. Next-cycle properties are
// written |-> ##1 (Verilator 5.052 mis-evaluates |=> on nets declared in a generate loop).
module bsn_cong_mon_chk
  import bsn_pkg::*;
#(
    parameter int unsigned VC_DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst,
    input logic  [ CONG_TS_W-1:0] ts,
    input logic  [   NUM_VCS-1:0] crd_take,
    input logic  [   NUM_VCS-1:0] crd_ret,
    input cong_t                  cong_base,
    input cong_t                  cong_value,
    // Internal stages of the monitor
    input logic                   interval_valid_q,
    input cong_t                  interval_q,
    input cong_t                  window_q        [CONG_WINDOW],
    input logic  [CONG_SUM_W-1:0] sum_q
);

  localparam int unsigned RefDepth = VC_DEPTH + 1;
  localparam int unsigned CntW = $clog2(RefDepth + 1);
  localparam int unsigned PtrW = $clog2(RefDepth);
  localparam int unsigned IntervalMax = (1 << CONG_W) - 1;

  bit                              reset_seen;
  logic  [CONG_TS_W-1:0]           ref_stamp          [NUM_VCS][RefDepth];
  logic  [  NUM_VCS-1:0][PtrW-1:0] ref_rd;
  logic  [  NUM_VCS-1:0][PtrW-1:0] ref_wr;
  logic  [  NUM_VCS-1:0][CntW-1:0] ref_cnt;
  cong_t                           exp_interval;
  logic                            exp_interval_valid;
  cong_t                           exp_value;

  initial reset_seen = 1'b0;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] p);
    return (p == PtrW'(RefDepth - 1)) ? '0 : p + PtrW'(1);
  endfunction

  function automatic cong_t sat_interval(logic [CONG_TS_W-1:0] elapsed);
    return (int'(elapsed) > IntervalMax) ? cong_t'(IntervalMax) : cong_t'(elapsed);
  endfunction

  // Reference stamp queues and the expected interval of the next cycle.
  always @(posedge clk) begin
    if (rst) begin
      reset_seen         <= 1'b1;
      ref_rd             <= '0;
      ref_wr             <= '0;
      ref_cnt            <= '0;
      exp_interval_valid <= 1'b0;
    end else begin
      exp_interval_valid <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic do_pop;
        logic do_push;
        do_pop  = crd_ret[v] && (ref_cnt[v] != '0);
        do_push = crd_take[v] && ((ref_cnt[v] != CntW'(RefDepth)) || do_pop);
        if (do_pop) begin
          ref_rd[v]          <= next_ptr(ref_rd[v]);
          exp_interval_valid <= 1'b1;
          exp_interval       <= sat_interval(ts - ref_stamp[v][ref_rd[v]]);
        end
        if (do_push) begin
          ref_stamp[v][ref_wr[v]] <= ts;
          ref_wr[v]               <= next_ptr(ref_wr[v]);
        end
        ref_cnt[v] <= ref_cnt[v] + CntW'(do_push) - CntW'(do_pop);
      end
    end
  end

  // Expected congestion value: from the sum and base of the previous cycle.
  logic  [CONG_SUM_W-1:0] window_sum;
  cong_t                  average;

  always_comb begin
    window_sum = '0;
    for (int i = 0; i < CONG_WINDOW; i++) begin
      window_sum = window_sum + CONG_SUM_W'(window_q[i]);
    end
  end

  assign average = cong_t'(sum_q >> CONG_WINDOW_LOG2);

  always @(posedge clk) begin
    exp_value <= (average > cong_base) ? cong_t'(average - cong_base) : '0;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_ret_onehot :
  assert property ($onehot0(crd_ret))
  else $error("bsn_cong_mon_chk: more than one credit returned in a cycle");

  a_interval_valid :
  assert property (interval_valid_q == exp_interval_valid)
  else $error("bsn_cong_mon_chk: interval registered without a paired credit return, or missed");

  a_interval :
  assert property (interval_valid_q |-> interval_q == exp_interval)
  else $error("bsn_cong_mon_chk: interval %0d, expected %0d", interval_q, exp_interval);

  a_sum :
  assert property (sum_q == window_sum)
  else $error("bsn_cong_mon_chk: held sum %0d, window contents sum to %0d", sum_q, window_sum);

  a_value :
  assert property (##1 cong_value == exp_value)
  else $error("bsn_cong_mon_chk: congestion value %0d, expected %0d", cong_value, exp_value);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_no_push_full :
    assert property (crd_take[v] && !crd_ret[v] |-> ref_cnt[v] < CntW'(VC_DEPTH))
    else $error("bsn_cong_mon_chk: stamp pushed into the full FIFO of VC %0d", v);
    a_no_pop_empty :
    assert property (crd_ret[v] |-> ref_cnt[v] != '0)
    else $error("bsn_cong_mon_chk: credit returned on VC %0d with no stamp", v);

    c_take_and_ret :
    cover property (crd_take[v] && crd_ret[v]);
  end

  c_saturated :
  cover property (interval_valid_q && (interval_q == cong_t'(IntervalMax)));
  c_value_nonzero :
  cover property (cong_value != '0);

endmodule
