-f rtl/bsn_router.f
syn/router/bsn_router_synth_top.sv
