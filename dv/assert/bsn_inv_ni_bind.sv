// Binds the invalidation-NI checker into every instance of bsn_inv_ni. Included through
// dv/assert/bsn_inv_ni_chk.f, with the tile link multiplexer's checker and its bind.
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
