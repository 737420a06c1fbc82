dv/assert/bsn_axi_adapter_chk.sv
dv/assert/bsn_adapter_bind.sv
