-f rtl/bsn_ni.f
rtl/router/bsn_tile_link_mux.sv
syn/pnr/inv_ni/bsn_ep_inv_ni_top.sv
