-f rtl/bsn_common.f
-f dv/assert/bsn_common_chk.f
dv/tb/common/tb_common_fifo.sv
dv/tb/common/tb_common_skid_buf.sv
dv/tb/common/tb_common_async_fifo.sv
dv/tb/common/tb_common_sync_2ff.sv
dv/tb/common/tb_common_rst_sync.sv
dv/tb/common/tb_common_hs_sync.sv
dv/tb/common/tb_common_arb_prio.sv
dv/tb/common/tb_common_arb_rr.sv
dv/tb/common/tb_common_credit_cnt.sv
dv/tb/common/tb_common.sv
--timescale 1ps/1ps
--top-module tb_common
