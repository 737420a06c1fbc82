# Equivalence proof of mutant M27 of dv/mutants/mutants.tsv (a deliberate test bug on a copy):
# the register block's QoS read-data OR starts from block 0's read data instead of zero.
# Gold: the product sources. Gate: the mutated copy that dv/scripts/run_mutants.sh leaves in
# build/mutants/M27/tree. Run from the repository root:
#   eqy -j 2 -d build/mutants/eqy_M27 dv/mutants/eqy/M27.eqy
# read_slang elaborates the wrapper into one flat module; eqy cuts it at the matched registers
# into combinational partitions (7,526 here) and proves each with SAT.

[gold]
read_slang -f dv/mutants/eqy/M27_gold.f --top bsn_regblock_eqy_top
hierarchy -top bsn_regblock_eqy_top
prep -top bsn_regblock_eqy_top
memory_map

[gate]
read_slang -f dv/mutants/eqy/M27_gate.f --top bsn_regblock_eqy_top
hierarchy -top bsn_regblock_eqy_top
prep -top bsn_regblock_eqy_top
memory_map

[strategy sat]
use sat
depth 1
