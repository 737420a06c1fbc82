# Equivalence proof of mutant M27 of dv/mutants/mutants.tsv (a deliberate test bug on a copy):
# the register block's QoS read-data OR starts from block 0's read data instead of zero, so block
# 0's data is ORed in twice (x | x = x). dv/scripts/run_mutants.sh reads these sources once from
# the product and once from the mutated copy, flattens the top below into one module each, and
# proves them equivalent with Yosys (equiv_make, equiv_simple, equiv_induct, equiv_status
# -assert). Paths are relative to the repository root.
# top: bsn_regblock_equiv_top
rtl/pkg/bsn_pkg.sv
rtl/pkg/bsn_cfg_server_mesh_pkg.sv
rtl/pkg/bsn_cfg_edge_pair_pkg.sv
rtl/pkg/bsn_qos_pkg.sv
rtl/pkg/bsn_ras_pkg.sv
rtl/pkg/bsn_byp_pkg.sv
rtl/if/bsn_apb_if.sv
rtl/if/bsn_qos_cfg_if.sv
rtl/common/bsn_sync_2ff.sv
rtl/common/bsn_rst_sync.sv
rtl/common/bsn_hs_sync.sv
rtl/regs/bsn_regs_pkg.sv
rtl/regs/bsn_err_log.sv
rtl/regs/bsn_cong_readout.sv
rtl/regs/bsn_qos_regs.sv
rtl/regs/bsn_ras_log.sv
rtl/regs/bsn_ras_regs.sv
rtl/regs/bsn_pm_regs.sv
rtl/regs/bsn_fault_regs.sv
rtl/regs/bsn_regblock.sv
dv/mutants/equiv/bsn_regblock_equiv_top.sv
