-f rtl/bsn_ni.f
syn/ini_ni/bsn_ini_ni_synth_top.sv
