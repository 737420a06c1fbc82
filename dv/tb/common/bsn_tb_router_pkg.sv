// bsn_tb_router_pkg: the recorder of the router probes, shared by the bound probe modules and
// the tests.
package bsn_tb_router_pkg;
  `include "bsn_tb_router_rec.sv"
endpackage
