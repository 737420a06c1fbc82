-f rtl/bsn_router.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_router_chk.f
+incdir+dv/tb/cong_mon
dv/tb/cong_mon/bsn_cong_mon_tb_if.sv
dv/tb/cong_mon/bsn_cong_mon_tb_pkg.sv
dv/tb/cong_mon/bsn_cong_mon_tb.sv
--top-module bsn_cong_mon_tb
