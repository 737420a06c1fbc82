-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
rtl/ni/bsn_rob_ingress.sv
rtl/ni/bsn_rob_slots.sv
rtl/ni/bsn_rob_beats.sv
rtl/ni/bsn_rob_tmo.sv
rtl/ni/bsn_rob_order.sv
rtl/ni/bsn_rob_rel_r.sv
rtl/ni/bsn_rob_rel_b.sv
rtl/ni/bsn_rob.sv
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_rob_chk.f
dv/tb/rob_smoke/bsn_rob_smoke_tb.sv
--top-module bsn_rob_smoke_tb
-GENTRIES=8
-GFLIT_W=64
-GID_W=4
-GSTREAMS=4
