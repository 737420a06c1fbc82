// bsn_cong_mon_tb_pkg: model, agent and tests of the congestion monitor testbench.
package bsn_cong_mon_tb_pkg;
  import bsn_pkg::*;

  int unsigned tb_errors = 0;

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= 30) $display("[%0t] ERROR %s", $time, msg);
  endfunction

  `include "bsn_cong_ref.svh"
  `include "bsn_cong_agent.svh"
  `include "bsn_cong_mon_test.svh"
  `include "bsn_cong_mon_test_directed.svh"
  `include "bsn_cong_mon_test_random.svh"
  `include "bsn_cong_mon_test_reset_traffic.svh"
endpackage
