// bsn_qch_agent_pkg: the Q-Channel agent: a clock-controller driver of QREQn on its own clock
// and a monitor that checks the device's QACCEPTn / QDENY / QACTIVE sequences against the AMBA
// Low Power Interface specification (Q-Channel chapter) and records every handshake.
package bsn_qch_agent_pkg;
  import bsn_tb_common_pkg::*;

  typedef virtual bsn_qch_if bsn_qch_vif_t;

  // Interface states of the Q-Channel, named as in the specification; Q_ILLEGAL for the two
  // combinations it does not define (QACCEPTn low with QDENY high).
  typedef enum int {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED,
    Q_CONTINUE,
    Q_ILLEGAL
  } qch_state_e;

  // Outcome of one quiescence request.
  typedef enum int {
    QCH_ACCEPTED,
    QCH_DENIED,
    QCH_TIMEOUT
  } qch_result_e;

  function automatic qch_state_e qch_state(logic qreqn, logic qacceptn, logic qdeny);
    case ({
      qreqn, qacceptn, qdeny
    })
      3'b110:  return Q_RUN;
      3'b010:  return Q_REQUEST;
      3'b000:  return Q_STOPPED;
      3'b100:  return Q_EXIT;
      3'b011:  return Q_DENIED;
      3'b111:  return Q_CONTINUE;
      default: return Q_ILLEGAL;
    endcase
  endfunction

  `include "bsn_qch_mon.sv"
  `include "bsn_qch_driver.sv"
  `include "bsn_qch_agent.sv"
endpackage
