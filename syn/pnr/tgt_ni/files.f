-f rtl/bsn_ni.f
syn/pnr/tgt_ni/bsn_ep_tgt_ni_top.sv
