// bsn_tb_ctl_if: control and sideband signals between a test and its harness.
// Function: a test raises req for one cycle of any clock to ask the harness for a reset of every
// domain; the harness asserts all resets together rst_delay ps after the next noc_clk edge (a
// point between edges; a test may move it) for its reset length and holds busy high from the
// request until every domain is out of reset again. irq is a copy of the top's interrupt
// output for the tests to observe. qreq_n drives the top's Q-Channel request (high: no request,
// the value at reset); qaccept_n, qdeny and qactive are copies of the top's Q-Channel outputs.
// noc_clk_stop high asks the harness to stop noc_clk (held low from its next falling edge, as a
// clock controller stops it in Q_STOPPED); low restarts it on its own period.
// Latency: none. Handshakes: req (test to harness), busy (harness to test).
interface bsn_tb_ctl_if;
  logic        req;
  logic        busy;
  logic        irq;
  logic        qreq_n = 1'b1;
  logic        qaccept_n;
  logic        qdeny;
  logic        qactive;
  logic        noc_clk_stop = 1'b0;
  int unsigned rst_delay = 137;
endinterface
