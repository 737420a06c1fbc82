// bsn_tb_router_pkg: the recorder of the router probes, shared by the bound probe modules and
// the tests, and the link-activity record of every router (clock-gating tests).
package bsn_tb_router_pkg;
  `include "bsn_tb_router_rec.sv"
  `include "bsn_tb_router_act.sv"
endpackage
