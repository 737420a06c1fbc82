dv/assert/bsn_rob_chk.sv
dv/assert/bsn_rob_bind.sv
