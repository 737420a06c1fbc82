// bsn_model_pkg: the transaction-level reference model of the fabric and its configuration
// view. It imports both configuration packages and reads every number from them.
package bsn_model_pkg;
  import bsn_tb_common_pkg::*;
  import bsn_axi_agent_pkg::*;

  `include "bsn_noc_cfg.sv"
  `include "bsn_qos_acct.sv"
  `include "bsn_excl_entry.sv"
  `include "bsn_excl_model.sv"
  `include "bsn_mcast_rec.sv"
  `include "bsn_mcast_model.sv"
  `include "bsn_fabric_model.sv"
endpackage
