// Gate-level build of the edge-pair top-level environment (make pnr-gate, syn/pnr_gate.sh): the
// harness, environment and tests of top_edge without the RTL and without the checkers and probes
// that bind into RTL modules; the script adds the synthesized netlist of bsn_edge_pair_top, the
// platform's standard-cell models and the register-file macro models (dv/tech).
--timescale 1ps/1ps
--no-sched-zero-delay
-f rtl/bsn_pkg.f
rtl/regs/bsn_regs_pkg.sv
+incdir+dv/agents/common
+incdir+dv/agents/axi
+incdir+dv/agents/apb
+incdir+dv/model
+incdir+dv/env
+incdir+dv/tests
dv/agents/common/bsn_tb_clk_if.sv
dv/agents/common/bsn_tb_flit_if.sv
dv/agents/common/bsn_tb_ctl_if.sv
dv/agents/common/bsn_tb_common_pkg.sv
+incdir+dv/tb/common
dv/tb/common/bsn_tb_router_pkg.sv
dv/agents/axi/bsn_axi_agent_pkg.sv
dv/agents/apb/bsn_apb_agent_pkg.sv
dv/model/bsn_model_pkg.sv
dv/env/bsn_top_env_pkg.sv
dv/tests/bsn_top_tests_pkg.sv
+incdir+dv/agents/link
dv/agents/link/bsn_link_pkg.sv
dv/tb/top_edge/bsn_tb_top_edge.sv
--top-module bsn_tb_top_edge
