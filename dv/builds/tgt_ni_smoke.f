-f rtl/bsn_ni.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_tgt_ni_chk.f
-f dv/assert/bsn_ni_ras_chk.f
+incdir+dv/tb/tgt_ni_smoke
dv/tb/tgt_ni_smoke/tgt_ni_smoke_pkg.sv
dv/tb/tgt_ni_smoke/tgt_ni_smoke_harness.sv
dv/tb/tgt_ni_smoke/tgt_ni_smoke_tb.sv
--top-module tgt_ni_smoke_tb
