-f rtl/bsn_ni.f
rtl/router/bsn_tile_link_mux.sv
syn/inv_ni/bsn_inv_ni_synth_top.sv
