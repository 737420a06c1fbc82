dv/assert/bsn_link_chk.sv
dv/assert/bsn_router_link_chk.sv
dv/assert/bsn_link_bind.sv
