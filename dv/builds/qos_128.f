-f rtl/bsn_qos.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_qos_chk.f
+incdir+dv/tb/qos
dv/tb/qos/bsn_qos_tb_if.sv
dv/tb/qos/bsn_qos_tb_pkg.sv
dv/tb/common/bsn_tb_clk_pair.sv
dv/tb/qos/bsn_qos_tb.sv
--timescale 1ps/1ps
--top-module bsn_qos_tb
-GDATA_W=128
-GBUILD='"qos_128"'
