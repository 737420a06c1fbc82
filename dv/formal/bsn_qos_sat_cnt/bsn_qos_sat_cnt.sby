# bsn_qos_sat_cnt: count and sticky flag against a reference, flag-count relation, monotonic count
# (full proofs, k-induction): a small size, the byte counters' size and the stall counters' size.
[tasks]
c8i4
c32i16
c32i1

[options]
mode prove

[engines]
smtbmc yices

[script]
c8i4: read_slang bsn_qos_sat_cnt.sv bsn_qos_sat_cnt_formal.sv -G CNT_W=8 -G INC_W=4
c32i16: read_slang bsn_qos_sat_cnt.sv bsn_qos_sat_cnt_formal.sv -G CNT_W=32 -G INC_W=16
c32i1: read_slang bsn_qos_sat_cnt.sv bsn_qos_sat_cnt_formal.sv -G CNT_W=32 -G INC_W=1
prep -top bsn_qos_sat_cnt_formal

[files]
../../../rtl/qos/bsn_qos_sat_cnt.sv
bsn_qos_sat_cnt_formal.sv
