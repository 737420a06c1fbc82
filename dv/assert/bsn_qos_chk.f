dv/assert/bsn_qos_chk.sv
dv/assert/bsn_qos_bind.sv
