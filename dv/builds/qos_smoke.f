-f rtl/bsn_qos.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_qos_chk.f
+incdir+dv/tb/qos_smoke
dv/tb/qos_smoke/bsn_qos_smoke_clk_if.sv
dv/tb/qos_smoke/bsn_qos_smoke_pkg.sv
dv/tb/qos_smoke/bsn_qos_smoke_tb.sv
--timescale 1ps/1ps
--top-module bsn_qos_smoke_tb
