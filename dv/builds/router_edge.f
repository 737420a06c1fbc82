-f rtl/bsn_router.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_link_chk.f
-f dv/assert/bsn_router_chk.f
-f dv/agents/link/bsn_link.f
+incdir+dv/tb/router
dv/tb/router/bsn_router_tb_pkg.sv
dv/tb/router/bsn_router_tb.sv
--top-module bsn_router_tb
+define+BSN_TB_EDGE_PAIR
-GX=0
-GY=0
