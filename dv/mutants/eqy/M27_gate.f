# Register block sources of the mutated copy of M27 (gate side of M27.eqy)
build/mutants/M27/tree/rtl/pkg/bsn_pkg.sv
build/mutants/M27/tree/rtl/pkg/bsn_cfg_server_mesh_pkg.sv
build/mutants/M27/tree/rtl/pkg/bsn_cfg_edge_pair_pkg.sv
build/mutants/M27/tree/rtl/pkg/bsn_qos_pkg.sv
build/mutants/M27/tree/rtl/if/bsn_apb_if.sv
build/mutants/M27/tree/rtl/if/bsn_qos_cfg_if.sv
build/mutants/M27/tree/rtl/common/bsn_sync_2ff.sv
build/mutants/M27/tree/rtl/common/bsn_rst_sync.sv
build/mutants/M27/tree/rtl/common/bsn_hs_sync.sv
build/mutants/M27/tree/rtl/regs/bsn_regs_pkg.sv
build/mutants/M27/tree/rtl/regs/bsn_err_log.sv
build/mutants/M27/tree/rtl/regs/bsn_cong_readout.sv
build/mutants/M27/tree/rtl/regs/bsn_qos_regs.sv
build/mutants/M27/tree/rtl/regs/bsn_regblock.sv
dv/mutants/eqy/bsn_regblock_eqy_top.sv
