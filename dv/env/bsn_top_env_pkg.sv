// bsn_top_env_pkg: the top-level environment: scoreboard, coverage, flit monitors, traffic
// sequence, watchdog and the environment class, and in a build with the register driver
// (BSN_SW_DRIVER) its DPI-C bridge. The flit monitors reuse the link agents
// (bsn_link_pkg).
package bsn_top_env_pkg;
  import bsn_tb_common_pkg::*;
  import bsn_axi_agent_pkg::*;
  import bsn_apb_agent_pkg::*;
  import bsn_model_pkg::*;
  import bsn_qch_agent_pkg::*;

  `include "bsn_top_cov_base.sv"
  `include "bsn_top_cov.sv"
  `include "bsn_top_scoreboard.sv"
  `include "bsn_mcast_sb.sv"
  `include "bsn_quiesce_watch.sv"
  `include "bsn_tb_flit_port.sv"
  `include "bsn_ni_flit_mon.sv"
  `include "bsn_top_mcast_cov.sv"
  `include "bsn_top_traffic_seq.sv"
  `include "bsn_mcast_seq.sv"
  `include "bsn_top_watchdog.sv"
  `include "bsn_qos_prog.sv"
  `include "bsn_top_split_mon.sv"
  `include "bsn_lat_rec.sv"
  typedef class bsn_lat_trace;
  `include "bsn_lat_tap.sv"
  `include "bsn_lat_trace.sv"
  `include "bsn_rsp_dst_count.sv"
  `include "bsn_tgt_rd_bytes.sv"
  `include "bsn_top_env.sv"
  // The register driver's bridge needs the driver's C files in the build (dv/builds/top_edge.f).
`ifdef BSN_SW_DRIVER
  `include "bsn_sw_bridge.sv"
`endif
endpackage
