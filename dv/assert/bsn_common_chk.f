dv/assert/bsn_fifo_chk.sv
dv/assert/bsn_skid_buf_chk.sv
dv/assert/bsn_async_fifo_chk.sv
dv/assert/bsn_hs_sync_chk.sv
dv/assert/bsn_arb_prio_chk.sv
dv/assert/bsn_arb_rr_chk.sv
dv/assert/bsn_arb_2class_chk.sv
dv/assert/bsn_credit_cnt_chk.sv
dv/assert/bsn_common_bind.sv
