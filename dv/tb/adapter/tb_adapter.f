-f rtl/bsn_adapter.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_adapter_chk.f
+incdir+dv/tb/adapter
dv/tb/adapter/tb_adapter_clk_if.sv
dv/tb/adapter/tb_adapter_pkg.sv
dv/tb/adapter/tb_adapter_mgr_bridge.sv
dv/tb/adapter/tb_adapter_sub_bridge.sv
dv/tb/adapter/tb_adapter.sv
--timescale 1ps/1ps
--top-module tb_adapter
