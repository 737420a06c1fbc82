-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
rtl/router/bsn_router_pkg.sv
rtl/router/bsn_router_vc_buf.sv
rtl/router/bsn_router_mcast.sv
rtl/router/bsn_hdr_check.sv
rtl/router/bsn_router_input.sv
rtl/router/bsn_vc_prio_mgr.sv
rtl/router/bsn_vc_alloc.sv
rtl/router/bsn_sa_in_arb.sv
rtl/router/bsn_sa_out_arb.sv
rtl/router/bsn_sw_alloc.sv
rtl/router/bsn_cong_mon.sv
rtl/router/bsn_route_sel.sv
rtl/router/bsn_router_output.sv
rtl/router/bsn_link_reg.sv
rtl/router/bsn_rtr_pm.sv
rtl/router/bsn_router.sv
rtl/router/bsn_tile_bypass.sv
rtl/router/bsn_tile_link_mux.sv
rtl/router/bsn_mesh.sv
