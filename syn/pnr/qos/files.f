-f rtl/bsn_qos.f
syn/qos/bsn_qos_synth_top.sv
