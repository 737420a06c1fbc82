// bsn_qch_port_chk: concurrent assertions of the AMBA Q-Channel rules on one device's Q-Channel.
// Function: sampled on the device clock (QREQn arrives asynchronously but is a register of the
// controller's clock; QACCEPTn and QDENY are registers of the device): QREQn falls only from
// Q_RUN and rises only from Q_STOPPED or Q_DENIED; QACCEPTn falls only from Q_REQUEST and rises
// only from Q_EXIT; QDENY rises only from Q_REQUEST and falls only from Q_CONTINUE; QACCEPTn low
// with QDENY high never occurs; QACCEPTn and QDENY never change in one cycle, nor in the cycle
// QREQn does (AMBA Low Power Interface specification, Q-Channel handshake rules). The values in
// reset are the Q-Channel monitor's check (bsn_qch_mon), run by the reset test.
// Latency: none. Handshakes: checks the four-phase QREQn / QACCEPTn or QDENY handshake.
module bsn_qch_port_chk (
    // Device clock and its reset (active high, synchronous)
    input logic clk,
    input logic rst,
    // Q-Channel
    input logic qreqn,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive
);

  a_no_undefined_state :
  assert property (@(posedge clk) disable iff (rst) !(!qacceptn && qdeny))
  else $error("Q-Channel: QACCEPTn low with QDENY high");

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown({qreqn, qacceptn, qdeny, qactive}))
  else $error("Q-Channel: unknown signal");

  a_qreqn_fall :
  assert property (@(posedge clk) disable iff (rst) $fell(
      qreqn
  ) |-> $past(
      qacceptn
  ) && !$past(
      qdeny
  ))
  else $error("Q-Channel: QREQn fell outside Q_RUN");

  a_qreqn_rise :
  assert property (@(posedge clk) disable iff (rst) $rose(
      qreqn
  ) |-> $past(
      qacceptn
  ) == $past(
      qdeny
  ))
  else $error("Q-Channel: QREQn rose outside Q_STOPPED and Q_DENIED");

  a_qacceptn_fall :
  assert property (@(posedge clk) disable iff (rst) $fell(
      qacceptn
  ) |-> !$past(
      qreqn
  ) && !$past(
      qdeny
  ))
  else $error("Q-Channel: QACCEPTn fell outside Q_REQUEST");

  a_qacceptn_rise :
  assert property (@(posedge clk) disable iff (rst) $rose(
      qacceptn
  ) |-> $past(
      qreqn
  ) && !$past(
      qdeny
  ))
  else $error("Q-Channel: QACCEPTn rose outside Q_EXIT");

  a_qdeny_rise :
  assert property (@(posedge clk) disable iff (rst) $rose(
      qdeny
  ) |-> !$past(
      qreqn
  ) && $past(
      qacceptn
  ))
  else $error("Q-Channel: QDENY rose outside Q_REQUEST");

  a_qdeny_fall :
  assert property (@(posedge clk) disable iff (rst) $fell(
      qdeny
  ) |-> $past(
      qreqn
  ) && $past(
      qacceptn
  ))
  else $error("Q-Channel: QDENY fell outside Q_CONTINUE");

  a_one_answer_change :
  assert property (@(posedge clk) disable iff (rst) !($changed(qacceptn) && $changed(qdeny)))
  else $error("Q-Channel: QACCEPTn and QDENY changed in one cycle");

  // The device answers only after it has seen the request change (its synchronizer): QACCEPTn
  // or QDENY never changes in the cycle QREQn does.
  a_answer_not_with_request :
  assert property (@(posedge clk) disable iff (rst) $changed(
      qreqn
  ) |-> !$changed(
      qacceptn
  ) && !$changed(
      qdeny
  ))
  else $error("Q-Channel: QACCEPTn or QDENY changed in the cycle QREQn did");

endmodule
