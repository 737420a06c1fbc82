// Binds the router's internal checkers into every instance of its sub-units.
// Included in a build through dv/assert/bsn_router_chk.f. The input checker carries the
// multicast checker of its input (bsn_router_mcast_chk, instance u_chk.u_mcast).
bind bsn_router_input bsn_router_input_chk #(
    .MESH_X  (MESH_X),
    .MESH_Y  (MESH_Y),
    .FLIT_W  (FLIT_W),
    .VC_DEPTH(VC_DEPTH)
) u_chk (
    .clk      (clk),
    .rst      (rst),
    .tile_x   (tile_x),
    .tile_y   (tile_y),
    .fault_cfg(fault_cfg),
    .in_valid (in_link.valid),
    .in_ftype (in_link.ftype),
    .in_vc    (in_link.vc),
    .in_data  (in_link.data),
    .in_side  (in_link.side),
    .crd_valid(in_link.crd_valid),
    .crd_vc   (in_link.crd_vc),
    .vc_state (vc_state),
    .vc_count (vc_count),
    .va_req   (va_req),
    .req_port (req_port),
    .va_gnt   (va_gnt),
    .va_gnt_vc(va_gnt_vc),
    .esc_fb   (esc_fb),
    .sa_gnt   (sa_gnt),
    .sa_gnt_vc(sa_gnt_vc),
    .st_ftype (st_ftype),
    .st_data  (st_data),
    .st_side  (st_side)
);

bind bsn_router_output bsn_router_output_chk #(
    .VC_DEPTH(VC_DEPTH)
) u_chk (
    .clk       (clk),
    .rst       (rst),
    .va_alloc  (va_alloc),
    .ovc_free  (ovc_free),
    .sa_gnt    (sa_gnt),
    .sa_gnt_ovc(sa_gnt_ovc),
    .crd_avail (crd_avail),
    .crd_take  (crd_take),
    .crd_ret   (crd_ret),
    .crd_count (crd_count),
    .xbar_sel_q(xbar_sel_q),
    .tail_sent (tail_sent),
    .out_valid (out_link.valid),
    .out_ftype (out_link.ftype),
    .out_vc    (out_link.vc)
);

bind bsn_cong_mon bsn_cong_mon_chk #(
    .VC_DEPTH(VC_DEPTH)
) u_chk (
    .clk             (clk),
    .rst             (rst),
    .ts              (ts),
    .crd_take        (crd_take),
    .crd_ret         (crd_ret),
    .cong_base       (cong_base),
    .cong_value      (cong_value),
    .interval_valid_q(interval_valid_q),
    .interval_q      (interval_q),
    .window_q        (window_q),
    .sum_q           (sum_q)
);

bind bsn_sw_alloc bsn_sw_alloc_chk u_chk (
    .clk(clk),
    .rst(rst),
    .fav(fav_q)
);

bind bsn_hdr_check bsn_hdr_check_chk #(
    .MESH_X     (MESH_X),
    .MESH_Y     (MESH_Y),
    .PORTS_BUILT(PORTS_BUILT)
) u_chk (
    .clk      (clk),
    .rst      (rst),
    .hpar_en  (hpar_en),
    .in_valid (in_valid),
    .in_ftype (in_ftype),
    .in_vc    (in_vc),
    .in_low   (in_low),
    .fix_route(fix_route),
    .store_low(store_low),
    .err_valid(err_valid),
    .err_vc   (err_vc)
);
