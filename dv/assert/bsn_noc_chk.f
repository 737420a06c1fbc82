dv/assert/bsn_noc_rst_in.sv
dv/assert/bsn_noc_adapter_chk.sv
dv/assert/bsn_noc_chk_bind.sv
