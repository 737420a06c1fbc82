// Binds the node-bypass checker into every bsn_mesh (bsn_mesh_byp_chk). Included in a build
// through dv/assert/bsn_router_chk.f.
bind bsn_mesh bsn_mesh_byp_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_byp_chk (
    .clk          (clk),
    .rst          (rst),
    .fault_map    (fault_map),
    .fault_cfg    (fault_cfg),
    .rtr_in_valid (rtr_in_valid),
    .rtr_in_crd   (rtr_in_crd),
    .rtr_out_valid(rtr_out_valid),
    .rtr_out_crd  (rtr_out_crd)
);
