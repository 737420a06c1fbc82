# bsn_arb_prio: combinational properties, proved for all inputs at N = 5 and N = 20 (k-induction,
# depth 1: the cell has no state, so the base case alone covers every input).
[tasks]
n5
n20

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
n5: read_slang bsn_arb_prio.sv bsn_arb_prio_formal.sv --top bsn_arb_prio_formal -G N=5
n20: read_slang bsn_arb_prio.sv bsn_arb_prio_formal.sv --top bsn_arb_prio_formal -G N=20
prep -top bsn_arb_prio_formal

[files]
../../../rtl/common/bsn_arb_prio.sv
bsn_arb_prio_formal.sv
