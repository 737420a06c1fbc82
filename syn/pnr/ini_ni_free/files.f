-f rtl/bsn_ni.f
syn/pnr/ini_ni_free/bsn_ep_ini_ni_top.sv
