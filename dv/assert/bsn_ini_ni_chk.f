dv/assert/bsn_ini_ni_chk.sv
dv/assert/bsn_ini_ni_bind.sv
