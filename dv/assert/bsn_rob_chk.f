dv/assert/bsn_rob_chk.sv
dv/assert/bsn_rob_bind.sv
dv/assert/bsn_rob_tmo_chk.sv
dv/assert/bsn_rob_tmo_bind.sv
