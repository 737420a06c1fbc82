// Signals of one bsn_cong_mon under test: the testbench drives the reset, the timestamp, the
// credit take and return strobes and the congestion base, and reads the congestion value.
interface bsn_cong_mon_tb_if
  import bsn_pkg::*;
(
    input logic clk
);
  logic                  rst;
  logic  [CONG_TS_W-1:0] ts;
  logic  [  NUM_VCS-1:0] crd_take;
  logic  [  NUM_VCS-1:0] crd_ret;
  cong_t                 cong_base;
  cong_t                 cong_value;
endinterface
