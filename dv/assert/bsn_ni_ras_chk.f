dv/assert/bsn_ni_inj_chk.sv
dv/assert/bsn_ni_ras_bind.sv
