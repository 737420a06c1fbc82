// bsn_qch_if: AMBA Q-Channel between a testbench clock controller and the device under test.
// Function: qreqn is driven by the controller (the Q-Channel agent's driver) on the controller's
// own clock (ctl_clk, asynchronous to the device); qacceptn, qdeny and qactive are driven by the
// device on its clock (dev_clk). ctl_rst and dev_rst are the two domains' resets, active high, as
// bsn_tb_clk_if gives them. The agent's monitor samples every signal on dev_clk, QREQn as the
// device's port sees it (qreqn_port), since a test may also request through another source.
// Latency: none. Handshakes: four-phase QREQn / QACCEPTn or QDENY (AMBA Low Power Interface
// specification, Q-Channel).
interface bsn_qch_if;
  logic ctl_clk;
  logic ctl_rst;
  logic dev_clk;
  logic dev_rst;
  logic qreqn = 1'b1;  // controller: low requests quiescence (high from time zero)
  logic qreqn_port;  // QREQn at the device's port (another source may also request; observed)
  logic qacceptn;  // device: low accepts (Q_STOPPED)
  logic qdeny;  // device: high denies (Q_DENIED)
  logic qactive;  // device: high while it has work (here: agent requests held while quiesced)
endinterface
