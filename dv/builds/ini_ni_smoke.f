-f rtl/bsn_ni.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_rob_chk.f
-f dv/assert/bsn_ini_ni_chk.f
-f dv/assert/bsn_ni_ras_chk.f
+incdir+dv/tb/ini_ni_smoke
dv/tb/ini_ni_smoke/ini_ni_smoke_tgt.sv
dv/tb/ini_ni_smoke/ini_ni_smoke_mgr.sv
dv/tb/ini_ni_smoke/ini_ni_smoke_harness.sv
dv/tb/ini_ni_smoke/tb_ini_ni_smoke.sv
--top-module tb_ini_ni_smoke
