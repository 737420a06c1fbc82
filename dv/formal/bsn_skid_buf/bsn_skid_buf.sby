# bsn_skid_buf: hold rule, occupancy, ready/valid flags, order and integrity (full proof, pdr).
[tasks]
w1
w4

[options]
mode prove

[engines]
abc pdr

[script]
w1: read_slang bsn_skid_buf.sv bsn_skid_buf_formal.sv --top bsn_skid_buf_formal -G WIDTH=1
w4: read_slang bsn_skid_buf.sv bsn_skid_buf_formal.sv --top bsn_skid_buf_formal -G WIDTH=4
prep -top bsn_skid_buf_formal

[files]
../../../rtl/common/bsn_skid_buf.sv
bsn_skid_buf_formal.sv
