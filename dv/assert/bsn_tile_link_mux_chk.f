dv/assert/bsn_tile_link_mux_chk.sv
dv/assert/bsn_tile_link_mux_bind.sv
