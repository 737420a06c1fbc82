-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
-f rtl/bsn_router.f
-f rtl/bsn_ni.f
-f rtl/bsn_adapter.f
-f rtl/bsn_qos.f
-f rtl/bsn_regs.f
rtl/top/bsn_cfg_check.sv
rtl/top/bsn_ini_port_map.sv
rtl/top/bsn_qch_ctrl.sv
rtl/top/bsn_noc.sv
rtl/top/bsn_server_mesh_top.sv
