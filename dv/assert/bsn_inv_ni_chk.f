dv/assert/bsn_tile_link_mux_chk.sv
dv/assert/bsn_tile_link_mux_bind.sv
dv/assert/bsn_inv_ni_chk.sv
dv/assert/bsn_inv_ni_bind.sv
