# Equivalence proof of mutant M27 of dv/mutants/mutants.tsv (a deliberate test bug on a copy):
# the register block's QoS read-data OR starts from block 0's read data instead of zero, so block
# 0's data is ORed in twice (x | x = x). dv/scripts/run_mutants.sh reads these sources once from
# the product and once from the mutated copy, flattens the top below into one module each, and
# proves them equivalent with Yosys (equiv_make, equiv_simple, equiv_induct, equiv_status
# -assert). Paths are relative to the repository root; a "-f" line reads the product's file list
# of the packages, interfaces, common cells or register block, so that a file added to the
# register block's list is read here too.
# top: bsn_regblock_equiv_top
-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
-f rtl/bsn_regs.f
dv/mutants/equiv/bsn_regblock_equiv_top.sv
