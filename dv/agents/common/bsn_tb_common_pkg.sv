// bsn_tb_common_pkg: reporting and probe registry shared by every testbench package.
package bsn_tb_common_pkg;
  typedef virtual bsn_tb_clk_if bsn_clk_vif_t;

  `include "bsn_tb_log.sv"
  `include "bsn_tb_probe_reg.sv"
endpackage
