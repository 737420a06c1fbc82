// Binds the invalidation-NI checker into every instance of bsn_inv_ni, and the tile link
// multiplexer checker into every instance of bsn_tile_link_mux (its INV_PORT form only: the
// form without an invalidation NI is wires). Included through dv/assert/bsn_inv_ni_chk.f.
bind bsn_inv_ni bsn_inv_ni_chk #(
    .FLIT_W     (FLIT_W),
    .VC_DEPTH   (VC_DEPTH),
    .OUTSTANDING(OUTSTANDING)
) u_chk (
    .clk          (clk),
    .rst          (rst),
    .in_valid     (net_in.valid),
    .in_vc        (net_in.vc),
    .in_crd_valid (net_in.crd_valid),
    .in_crd_vc    (net_in.crd_vc),
    .out_valid    (net_out.valid),
    .out_ftype    (net_out.ftype),
    .out_vc       (net_out.vc),
    .out_data     (net_out.data),
    .out_crd_valid(net_out.crd_valid),
    .out_crd_vc   (net_out.crd_vc),
    .stall        (net_stall),
    .awid         (axi.awid),
    .awaddr       (axi.awaddr),
    .awlen        (axi.awlen),
    .awsize       (axi.awsize),
    .awburst      (axi.awburst),
    .awqos        (axi.awqos),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .wdata        (axi.wdata),
    .wstrb        (axi.wstrb),
    .wlast        (axi.wlast),
    .wvalid       (axi.wvalid),
    .wready       (axi.wready),
    .bvalid       (axi.bvalid),
    .bready       (axi.bready),
    .arvalid      (axi.arvalid)
);

bind bsn_tile_link_mux bsn_tile_link_mux_chk #(
    .FLIT_W  (FLIT_W),
    .VC_DEPTH(VC_DEPTH)
) u_chk (
    .clk              (clk),
    .rst              (rst || !INV_PORT),
    .rtr_in_valid     (rtr_in.valid),
    .rtr_in_vc        (rtr_in.vc),
    .rtr_in_data      (rtr_in.data),
    .rtr_in_crd_valid (rtr_in.crd_valid),
    .rtr_in_crd_vc    (rtr_in.crd_vc),
    .rtr_out_valid    (rtr_out.valid),
    .rtr_out_vc       (rtr_out.vc),
    .rtr_out_crd_valid(rtr_out.crd_valid),
    .rtr_out_crd_vc   (rtr_out.crd_vc),
    .ini_out_valid    (ini_out.valid),
    .ini_out_vc       (ini_out.vc),
    .ini_out_data     (ini_out.data),
    .ini_out_crd_valid(ini_out.crd_valid),
    .ini_in_valid     (ini_in.valid),
    .ini_in_crd_valid (ini_in.crd_valid),
    .ini_in_crd_vc    (ini_in.crd_vc),
    .ini_stall        (ini_stall),
    .inv_out_valid    (inv_out.valid),
    .inv_out_vc       (inv_out.vc),
    .inv_out_data     (inv_out.data),
    .inv_out_crd_valid(inv_out.crd_valid),
    .inv_in_valid     (inv_in.valid),
    .inv_in_crd_valid (inv_in.crd_valid),
    .inv_in_crd_vc    (inv_in.crd_vc),
    .inv_stall        (inv_stall)
);
