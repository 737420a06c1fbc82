// bsn_qos_tb_if: testbench side of one bsn_qos_regulator: both clocks and resets and the clock
// settings that the test chooses (agent_clk and apb_clk are asynchronous: their periods have no
// common small multiple and their edges are offset).
// Latency: none. Handshakes: none; each reset changes only right after an edge of its clock.
interface bsn_qos_tb_if;
  logic        agent_clk;
  logic        agent_rst;
  logic        apb_clk;
  logic        apb_rst;
  // clock settings, written by the test before clk_run is set
  bit          clk_run;
  int unsigned agent_half_ps;
  int unsigned apb_half_ps;
  int unsigned apb_offset_ps;
endinterface
