// Packages and interfaces of the top-level environment (agents, model, environment, tests),
// without the probes that bind into RTL modules: shared by bsn_tb_env.f and the gate-level build.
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
-f dv/agents/qch/bsn_qch.f
dv/model/bsn_model_pkg.sv
dv/env/bsn_top_env_pkg.sv
dv/tests/bsn_top_tests_pkg.sv
