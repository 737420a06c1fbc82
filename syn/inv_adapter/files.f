-f rtl/bsn_adapter.f
syn/adapter/bsn_inv_adapter_synth_top.sv
