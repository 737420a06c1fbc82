// Bound checker of bsn_rob_tmo (bound into every instance by bsn_rob_tmo_bind.sv).
//
// Expiry: at most one slot per cycle, only a slot that waits and is not yet expired, only while
// the timeout is on (en and a non-zero bound, registered), and only the lowest-numbered slot of
// those that were due; each expiry gives one TIMEOUT event one cycle later and no event comes
// without one. Counters: they never pass the bound they counted to, change only on a tick or an
// allocation, and an allocation clears the counter, the due flag and the expired flag and
// increments the generation (modulo 2**GEN_W), which changes at no other time.
// Checks start after the first reset and are off while rst is high.
module bsn_rob_tmo_chk #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned BOUND_W = 4
) (
    input logic                                     clk,
    input logic                                     rst,
    input logic                                     on_q,
    input logic                                     tick_q,
    input logic          [BOUND_W-1:0]              bound,
    input logic          [ENTRIES-1:0]              alloc_oh,
    input logic          [ENTRIES-1:0]              slot_wait,
    input logic          [ENTRIES-1:0][BOUND_W-1:0] cnt_q,
    input logic          [ENTRIES-1:0]              due_q,
    input logic          [ENTRIES-1:0]              sel_q,
    input logic          [ENTRIES-1:0]              exp_q,
    input bsn_pkg::gen_t [ENTRIES-1:0]              gen_q,
    input logic          [ENTRIES-1:0]              expire_oh,
    input logic                                     tmo_valid
);

  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_expire_onehot :
  assert property ($onehot0(expire_oh))
  else $error("bsn_rob_tmo_chk: several slots expire in one cycle");
  a_sel_onehot :
  assert property ($onehot0(sel_q))
  else $error("bsn_rob_tmo_chk: several slots selected in one cycle");
  a_expire_waits :
  assert property ((expire_oh & ~(slot_wait & ~exp_q)) == '0)
  else $error("bsn_rob_tmo_chk: expiry of a slot that does not wait or has expired");
  // The selection is the lowest due and waiting slot of the previous cycle.
  a_sel_lowest :
  assert property (##1 (sel_q == ($past(due_q & slot_wait) & -$past(due_q & slot_wait))))
  else $error("bsn_rob_tmo_chk: the selected slot is not the lowest due slot");
  a_due_on :
  assert property ((due_q & ~$past(due_q)) != '0 |-> $past(on_q && tick_q))
  else $error("bsn_rob_tmo_chk: a slot became due without a tick of an enabled timeout");
  a_event :
  assert property ((expire_oh != '0) |-> ##1 tmo_valid)
  else $error("bsn_rob_tmo_chk: expiry without a TIMEOUT event");
  a_event_src :
  assert property (##1 (tmo_valid |-> $past(expire_oh != '0)))
  else $error("bsn_rob_tmo_chk: TIMEOUT event without an expiry");

  for (genvar e = 0; e < ENTRIES; e++) begin : g_slot
    a_cnt_bound :
    assert property (##1 ((cnt_q[e] != $past(
        cnt_q[e]
    )) && !$past(
        alloc_oh[e]
    ) |-> $past(
        tick_q && slot_wait[e] && (cnt_q[e] < bound)
    ) && (cnt_q[e] == $past(
        cnt_q[e]
    ) + BOUND_W'(1))))
    else $error("bsn_rob_tmo_chk: counter of slot %0d changed without a tick or past bound", e);
    a_alloc_clear :
    assert property (alloc_oh[e] |-> ##1 (cnt_q[e] == '0) && !due_q[e] && !exp_q[e] &&
                                     (gen_q[e] == $past(
        gen_q[e]
    ) + bsn_pkg::gen_t'(1)))
    else $error("bsn_rob_tmo_chk: allocation of slot %0d did not clear its timeout state", e);
    a_gen_stable :
    assert property (##1 (!$past(alloc_oh[e]) |-> (gen_q[e] == $past(gen_q[e]))))
    else $error("bsn_rob_tmo_chk: generation of slot %0d changed without an allocation", e);
  end

endmodule
