# bsn_arb_rr: grant properties against a reference pointer, and the N-cycle fairness bound.
[tasks]
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang bsn_arb_prio.sv bsn_arb_rr.sv bsn_arb_rr_formal.sv --top bsn_arb_rr_formal -G N=4
n5: read_slang bsn_arb_prio.sv bsn_arb_rr.sv bsn_arb_rr_formal.sv --top bsn_arb_rr_formal -G N=5
prep -top bsn_arb_rr_formal

[files]
../../../rtl/common/bsn_arb_prio.sv
../../../rtl/common/bsn_arb_rr.sv
bsn_arb_rr_formal.sv
