// bsn_tb_ni_probe_bind: binds a flit-link probe onto both links of every initiator NI and target
// NI (net_out: flits the NI sends, net_in: flits it receives).
bind bsn_ini_ni bsn_tb_ni_link_probe #(
    .MESH_X  (MESH_X),
    .FLIT_W  (FLIT_W),
    .VC_DEPTH(VC_DEPTH),
    .IS_TGT  (1'b0),
    .IS_OUT  (1'b1)
) u_tb_probe_out (
    .clk      (clk),
    .rst      (rst),
    .node_x   (node_x),
    .node_y   (node_y),
    // A stalled flit (tile link multiplexer) is sent in the cycle its stall ends.
    .valid    (net_out.valid && !net_stall),
    .ftype    (net_out.ftype),
    .vc       (net_out.vc),
    .data     (net_out.data),
    .side     (net_out.side),
    .crd_valid(net_out.crd_valid),
    .crd_vc   (net_out.crd_vc)
);

bind bsn_ini_ni bsn_tb_ni_link_probe #(
    .MESH_X  (MESH_X),
    .FLIT_W  (FLIT_W),
    .VC_DEPTH(VC_DEPTH),
    .IS_TGT  (1'b0),
    .IS_OUT  (1'b0)
) u_tb_probe_in (
    .clk      (clk),
    .rst      (rst),
    .node_x   (node_x),
    .node_y   (node_y),
    .valid    (net_in.valid),
    .ftype    (net_in.ftype),
    .vc       (net_in.vc),
    .data     (net_in.data),
    .side     (net_in.side),
    .crd_valid(net_in.crd_valid),
    .crd_vc   (net_in.crd_vc)
);

bind bsn_tgt_ni bsn_tb_ni_link_probe #(
    .MESH_X  (MESH_X),
    .FLIT_W  (FLIT_W),
    .VC_DEPTH(VC_DEPTH),
    .IS_TGT  (1'b1),
    .IS_OUT  (1'b1)
) u_tb_probe_out (
    .clk      (clk),
    .rst      (rst),
    .node_x   (node_x),
    .node_y   (node_y),
    .valid    (net_out.valid),
    .ftype    (net_out.ftype),
    .vc       (net_out.vc),
    .data     (net_out.data),
    .side     (net_out.side),
    .crd_valid(net_out.crd_valid),
    .crd_vc   (net_out.crd_vc)
);

bind bsn_tgt_ni bsn_tb_ni_link_probe #(
    .MESH_X  (MESH_X),
    .FLIT_W  (FLIT_W),
    .VC_DEPTH(VC_DEPTH),
    .IS_TGT  (1'b1),
    .IS_OUT  (1'b0)
) u_tb_probe_in (
    .clk      (clk),
    .rst      (rst),
    .node_x   (node_x),
    .node_y   (node_y),
    .valid    (net_in.valid),
    .ftype    (net_in.ftype),
    .vc       (net_in.vc),
    .data     (net_in.data),
    .side     (net_in.side),
    .crd_valid(net_in.crd_valid),
    .crd_vc   (net_in.crd_vc)
);
