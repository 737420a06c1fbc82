// Gate-level build of the edge-pair top-level environment (make pnr-gate, syn/pnr_gate.sh): the
// harness, environment and tests of top_edge without the RTL and without the checkers and probes
// that bind into RTL modules; the script adds the synthesized netlist of bsn_edge_pair_top, the
// platform's standard-cell models and the register-file macro models (dv/tech).
--timescale 1ps/1ps
--no-sched-zero-delay
-f rtl/bsn_pkg.f
rtl/regs/bsn_regs_pkg.sv
-f dv/tb/common/bsn_tb_env_pkgs.f
dv/model/bsn_route_model_pkg.sv
+incdir+dv/agents/link
dv/agents/link/bsn_link_pkg.sv
dv/assert/bsn_qch_port_chk.sv
dv/tb/top_edge/bsn_tb_top_edge.sv
--top-module bsn_tb_top_edge
