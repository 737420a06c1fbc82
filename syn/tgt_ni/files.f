-f rtl/bsn_ni.f
syn/tgt_ni/bsn_tgt_ni_synth_top.sv
