# Register block sources of the product (gold side of M27.eqy)
rtl/pkg/bsn_pkg.sv
rtl/pkg/bsn_cfg_server_mesh_pkg.sv
rtl/pkg/bsn_cfg_edge_pair_pkg.sv
rtl/pkg/bsn_qos_pkg.sv
rtl/if/bsn_apb_if.sv
rtl/if/bsn_qos_cfg_if.sv
rtl/common/bsn_sync_2ff.sv
rtl/common/bsn_rst_sync.sv
rtl/common/bsn_hs_sync.sv
rtl/regs/bsn_regs_pkg.sv
rtl/regs/bsn_err_log.sv
rtl/regs/bsn_cong_readout.sv
rtl/regs/bsn_qos_regs.sv
rtl/regs/bsn_regblock.sv
dv/mutants/eqy/bsn_regblock_eqy_top.sv
