rtl/pkg/bsn_pkg.sv
rtl/pkg/bsn_byp_pkg.sv
rtl/pkg/bsn_cfg_server_mesh_pkg.sv
rtl/pkg/bsn_cfg_edge_pair_pkg.sv
rtl/pkg/bsn_qos_pkg.sv
rtl/pkg/bsn_ras_pkg.sv
rtl/if/bsn_link_if.sv
rtl/if/bsn_pm_if.sv
rtl/if/bsn_axi_if.sv
rtl/if/bsn_apb_if.sv
rtl/if/bsn_rob_if.sv
rtl/if/bsn_qos_cfg_if.sv
