-f rtl/bsn_ni.f
rtl/router/bsn_tile_link_mux.sv
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_ni_ras_chk.f
-f dv/assert/bsn_inv_ni_chk.f
dv/tb/inv_ni/bsn_inv_ni_harness.sv
dv/tb/inv_ni/bsn_inv_ni_tb.sv
--top-module bsn_inv_ni_tb
