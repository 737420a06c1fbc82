// Q-Channel agent: interface and package (needs bsn_tb_common_pkg).
+incdir+dv/agents/qch
dv/agents/qch/bsn_qch_if.sv
dv/agents/qch/bsn_qch_agent_pkg.sv
