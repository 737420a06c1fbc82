dv/assert/bsn_qos_regs_chk.sv
dv/assert/bsn_regs_bind.sv
