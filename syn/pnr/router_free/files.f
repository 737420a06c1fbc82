-f rtl/bsn_router.f
syn/pnr/router_free/bsn_router_free_top.sv
