-f rtl/bsn_ni.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_rob_chk.f
-f dv/assert/bsn_ini_ni_chk.f
-f dv/assert/bsn_ni_ras_chk.f
+incdir+dv/tb/ini_ni_mcast
dv/tb/ini_ni_mcast/ini_ni_mcast_harness.sv
dv/tb/ini_ni_mcast/tb_ini_ni_mcast.sv
--top-module tb_ini_ni_mcast
