// bsn_mesh_tb_pkg: environment and tests of the mesh testbench (bsn_mesh_tb).
package bsn_mesh_tb_pkg;
  import bsn_pkg::*;
  import bsn_link_pkg::*;

  `include "bsn_mesh_pm.svh"
  `include "bsn_mesh_env.svh"
  `include "bsn_mesh_test.svh"
  `include "bsn_mesh_test_uniform_random.svh"
  `include "bsn_mesh_test_hotspot_flits.svh"
  `include "bsn_mesh_test_transpose.svh"
  `include "bsn_mesh_test_reset_traffic.svh"
  `include "bsn_mesh_test_zero_load_latency.svh"
  `include "bsn_mesh_test_credit_loop.svh"
  `include "bsn_mesh_test_throughput.svh"
  `include "bsn_mesh_ring_probe.svh"
  `include "bsn_mesh_test_adaptive_hotspot.svh"
  `include "bsn_mesh_test_deadlock_cycle.svh"
  `include "bsn_mesh_test_deadlock_random.svh"
  `include "bsn_mesh_test_pm_phases.svh"
  `include "bsn_mesh_test_pm_wake2.svh"
  `include "bsn_mesh_test_pm_random.svh"
  `include "bsn_mesh_test_byp_all.svh"
endpackage
