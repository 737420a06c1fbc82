-f rtl/bsn_adapter.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_adapter_chk.f
+incdir+dv/tb/adapter_smoke
dv/tb/adapter_smoke/bsn_adapter_smoke_pkg.sv
dv/tb/adapter_smoke/bsn_adapter_smoke_sub.sv
dv/tb/adapter_smoke/bsn_adapter_smoke_mgr.sv
dv/tb/adapter_smoke/bsn_adapter_smoke_tb.sv
--timescale 1ps/1ps
--top-module bsn_adapter_smoke_tb
