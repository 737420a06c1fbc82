dv/assert/bsn_router_mcast_chk.sv
dv/assert/bsn_router_input_chk.sv
dv/assert/bsn_hdr_check_chk.sv
dv/assert/bsn_router_output_chk.sv
dv/assert/bsn_cong_mon_chk.sv
dv/assert/bsn_sw_alloc_chk.sv
dv/assert/bsn_router_bind.sv
dv/assert/bsn_rtr_pm_chk.sv
dv/assert/bsn_pm_bind.sv
dv/assert/bsn_mesh_byp_chk.sv
dv/assert/bsn_mesh_byp_bind.sv
