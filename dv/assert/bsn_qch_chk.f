dv/assert/bsn_qch_chk.sv
dv/assert/bsn_ini_hold_chk.sv
dv/assert/bsn_qch_bind.sv
