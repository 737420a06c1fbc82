# bsn_credit_cnt: count tracking, range and avail flag at three depths.
[tasks]
d1
d3
d4

[options]
mode prove

[engines]
smtbmc yices

[script]
d1: read_slang bsn_credit_cnt.sv bsn_credit_cnt_formal.sv --top bsn_credit_cnt_formal -G DEPTH=1
d3: read_slang bsn_credit_cnt.sv bsn_credit_cnt_formal.sv --top bsn_credit_cnt_formal -G DEPTH=3
d4: read_slang bsn_credit_cnt.sv bsn_credit_cnt_formal.sv --top bsn_credit_cnt_formal -G DEPTH=4
prep -top bsn_credit_cnt_formal

[files]
../../../rtl/common/bsn_credit_cnt.sv
bsn_credit_cnt_formal.sv
