// Bound checker of bsn_qch_ctrl, the fabric quiesce controller (bound by bsn_pm_bind.sv).
// Q-Channel, device side: qaccept_n falls only in QUIESCED with QREQn low, and rises only after
// QREQn was high; qdeny rises only with QREQn low and falls only after QREQn was high; qaccept_n
// low and qdeny high never together. Controller side (the environment): QREQn does not rise
// while a request is neither accepted nor denied. Drain: the fabric stays drained in every cycle
// of QUIESCED after the first.
// Checks start after the first reset and are off while rst is high.
module bsn_qch_chk (
    input logic clk,
    input logic rst,
    input logic qreq_n_s,      // QREQn after its synchronizer
    input logic qaccept_n,
    input logic qdeny,
    input logic fab_quiesced,
    input logic drained
);
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  a_accept_fall :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $fell(
      qaccept_n
  ) |-> fab_quiesced && $past(
      !qreq_n_s
  ))
  else $error("bsn_qch_chk: QACCEPTn fell outside QUIESCED or without QREQn low");

  a_accept_rise :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $rose(
      qaccept_n
  ) |-> $past(
      qreq_n_s
  ))
  else $error("bsn_qch_chk: QACCEPTn rose while QREQn was low");

  a_deny_rise :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $rose(
      qdeny
  ) |-> $past(
      !qreq_n_s
  ))
  else $error("bsn_qch_chk: QDENY rose without QREQn low");

  a_deny_fall :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $fell(qdeny) |-> $past(qreq_n_s))
  else $error("bsn_qch_chk: QDENY fell while QREQn was low");

  a_excl :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(!qaccept_n && qdeny))
  else $error("bsn_qch_chk: QACCEPTn low and QDENY high together");

  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $rose(
      qreq_n_s
  ) |-> $past(
      !qaccept_n || qdeny
  ))
  else $error("bsn_qch_chk: QREQn withdrawn before accept or deny (controller protocol)");

  a_stay_drained :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) fab_quiesced && $past(
      fab_quiesced
  ) |-> drained)
  else $error("bsn_qch_chk: activity in the fabric while quiesced");

  c_accept :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) $fell(qaccept_n));
  c_deny :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) $rose(qdeny));

endmodule
