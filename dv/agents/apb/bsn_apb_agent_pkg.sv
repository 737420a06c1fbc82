// bsn_apb_agent_pkg: the APB4 manager agent and its sequences.
package bsn_apb_agent_pkg;
  import bsn_tb_common_pkg::*;

  typedef virtual bsn_apb_if #(
      .ADDR_W(12),
      .DATA_W(32)
  ) bsn_apb_vif_t;

  `include "bsn_apb_txn.sv"
  `include "bsn_apb_driver.sv"
  `include "bsn_apb_mon.sv"
  `include "bsn_apb_agent.sv"
  `include "bsn_apb_seq.sv"
  `include "bsn_apb_write_seq.sv"
  `include "bsn_apb_read_seq.sv"
  `include "bsn_apb_slverr_seq.sv"
endpackage
