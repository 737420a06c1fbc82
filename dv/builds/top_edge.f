dv/builds/no_inline.vlt
--timescale 1ps/1ps
--coverage-user
--no-sched-zero-delay
+define+BSN_NOC_BINDS
+define+BSN_SW_DRIVER
-f rtl/bsn_edge_pair.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_adapter_chk.f
-f dv/assert/bsn_noc_chk.f
-f dv/assert/bsn_ini_ni_chk.f
-f dv/assert/bsn_ni_ras_chk.f
-f dv/assert/bsn_rob_chk.f
-f dv/assert/bsn_tgt_ni_chk.f
-f dv/assert/bsn_inv_ni_chk.f
-f dv/assert/bsn_qos_chk.f
-f dv/assert/bsn_regs_chk.f
-f dv/assert/bsn_link_chk.f
-f dv/assert/bsn_router_chk.f
-f dv/assert/bsn_qch_chk.f
-f dv/agents/link/bsn_link.f
-f dv/tb/common/bsn_tb_env.f
dv/tb/common/bsn_tb_ni_link_probe.sv
dv/tb/common/bsn_tb_ni_probe_bind.sv
dv/tb/top_edge/bsn_tb_top_edge.sv
sw/bsn_driver.c
dv/env/bsn_sw_dpi.c
--top-module bsn_tb_top_edge
