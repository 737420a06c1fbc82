dv/assert/bsn_qos_chk.sv
dv/assert/bsn_qos_bind.sv
dv/assert/bsn_qos_sat_cnt_chk.sv
dv/assert/bsn_qos_sat_cnt_bind.sv
