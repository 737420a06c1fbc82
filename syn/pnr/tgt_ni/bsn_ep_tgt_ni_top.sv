// bsn_ep_tgt_ni_top: flat-port wrapper of the edge-pair bsn_tgt_ni for its layout.
// Function: brings every port of the target NI out to flat ports: its request link from the
// router (net_in), its response link into the router (net_out), its AXI4 manager port, the
// low-class cap, error protection, header checks and injection, drain status and sleep
// handshake, and the node bypass configuration. Parameters: as the edge-pair top instantiates
// it (bsn_cfg_edge_pair_pkg): the memory target at node (1, 1), 64-bit, TGT_ID_W 8, 8 tracker
// entries of which 2 reserved for the high class, its own exclusive monitor with 4 entries, no
// atomic unit (node table).
// Latency: that of bsn_tgt_ni. Handshakes: AXI4 valid/ready; the links those of bsn_link_if.
module bsn_ep_tgt_ni_top
  import bsn_pkg::*;
  import bsn_cfg_edge_pair_pkg::*;
#(
    parameter int unsigned X = 1,
    parameter int unsigned Y = 1
) (
    // Node bypass: applied fault configuration (a register of the register block in use)
    input  byp_cfg_t                 fault_cfg,
    // Clock and synchronous reset (noc_clk)
    input  logic                     clk,
    input  logic                     rst,
    // Request link from the local router: flits in, credits out
    input  logic                     net_in_valid,
    input  logic     [          1:0] net_in_ftype,
    input  logic     [     VC_W-1:0] net_in_vc,
    input  logic     [   FLIT_W-1:0] net_in_data,
    input  logic     [ FLIT_W/8-1:0] net_in_side,
    input  logic     [FLIT_W/64-1:0] net_in_dpar,
    input  logic     [FLIT_W/64-1:0] net_in_poison,
    output logic                     net_in_crd_valid,
    output logic     [     VC_W-1:0] net_in_crd_vc,
    // Response link into the local router: flits out, credits in
    output logic                     net_out_valid,
    output logic     [          1:0] net_out_ftype,
    output logic     [     VC_W-1:0] net_out_vc,
    output logic     [   FLIT_W-1:0] net_out_data,
    output logic     [ FLIT_W/8-1:0] net_out_side,
    output logic     [FLIT_W/64-1:0] net_out_dpar,
    output logic     [FLIT_W/64-1:0] net_out_poison,
    input  logic                     net_out_crd_valid,
    input  logic     [     VC_W-1:0] net_out_crd_vc,
    // AXI4 manager port: write address
    output logic     [ TGT_ID_W-1:0] axi_awid,
    output logic     [   ADDR_W-1:0] axi_awaddr,
    output logic     [          7:0] axi_awlen,
    output logic     [          2:0] axi_awsize,
    output logic     [          1:0] axi_awburst,
    output logic                     axi_awlock,
    output logic     [          3:0] axi_awcache,
    output logic     [          2:0] axi_awprot,
    output logic     [          3:0] axi_awqos,
    output logic     [          5:0] axi_awatop,
    output logic                     axi_awvalid,
    input  logic                     axi_awready,
    // AXI4 manager port: write data
    output logic     [   FLIT_W-1:0] axi_wdata,
    output logic     [ FLIT_W/8-1:0] axi_wstrb,
    output logic     [FLIT_W/64-1:0] axi_wpoison,
    output logic                     axi_wlast,
    output logic                     axi_wvalid,
    input  logic                     axi_wready,
    // AXI4 manager port: write response
    input  logic     [ TGT_ID_W-1:0] axi_bid,
    input  logic     [          1:0] axi_bresp,
    input  logic                     axi_bvalid,
    output logic                     axi_bready,
    // AXI4 manager port: read address
    output logic     [ TGT_ID_W-1:0] axi_arid,
    output logic     [   ADDR_W-1:0] axi_araddr,
    output logic     [          7:0] axi_arlen,
    output logic     [          2:0] axi_arsize,
    output logic     [          1:0] axi_arburst,
    output logic                     axi_arlock,
    output logic     [          3:0] axi_arcache,
    output logic     [          2:0] axi_arprot,
    output logic     [          3:0] axi_arqos,
    output logic                     axi_arvalid,
    input  logic                     axi_arready,
    // AXI4 manager port: read data
    input  logic     [ TGT_ID_W-1:0] axi_rid,
    input  logic     [   FLIT_W-1:0] axi_rdata,
    input  logic     [          1:0] axi_rresp,
    input  logic     [FLIT_W/64-1:0] axi_rpoison,
    input  logic                     axi_rlast,
    input  logic                     axi_rvalid,
    output logic                     axi_rready,
    // Low-class outstanding cap from the register block
    input  logic     [          7:0] lo_cap,
    // Error protection
    input  logic                     dpar_en,
    output logic                     dpar_err,
    // Header protection and error injection
    input  logic                     hpar_en,
    output logic                     hdr_err,
    output vc_t                      hdr_err_vc,
    output logic                     rsp_err,
    output vc_t                      rsp_err_vc,
    input  logic                     inj_arm,
    input  logic     [          1:0] inj_kind,
    input  logic                     inj_gran,
    output logic                     inj_done,
    // Drain status; sleep handshake of the local router's input link
    output logic                     idle,
    input  logic                     pm_sleep_req,
    output logic                     pm_sleep_ack,
    output logic                     pm_wake
);

  bsn_link_if #(.FLIT_W(FLIT_W)) net_in ();
  bsn_link_if #(.FLIT_W(FLIT_W)) net_out ();

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (TGT_ID_W)
  ) axi ();

  // Request link
  assign net_in.valid      = net_in_valid;
  assign net_in.ftype      = flit_type_e'(net_in_ftype);
  assign net_in.vc         = net_in_vc;
  assign net_in.data       = net_in_data;
  assign net_in.side       = net_in_side;
  assign net_in.dpar       = net_in_dpar;
  assign net_in.poison     = net_in_poison;
  assign net_in_crd_valid  = net_in.crd_valid;
  assign net_in_crd_vc     = net_in.crd_vc;
  // Response link
  assign net_out_valid     = net_out.valid;
  assign net_out_ftype     = net_out.ftype;
  assign net_out_vc        = net_out.vc;
  assign net_out_data      = net_out.data;
  assign net_out_side      = net_out.side;
  assign net_out_dpar      = net_out.dpar;
  assign net_out_poison    = net_out.poison;
  assign net_out.crd_valid = net_out_crd_valid;
  assign net_out.crd_vc    = net_out_crd_vc;
  // Write address
  assign axi_awid          = axi.awid;
  assign axi_awaddr        = axi.awaddr;
  assign axi_awlen         = axi.awlen;
  assign axi_awsize        = axi.awsize;
  assign axi_awburst       = axi.awburst;
  assign axi_awlock        = axi.awlock;
  assign axi_awcache       = axi.awcache;
  assign axi_awprot        = axi.awprot;
  assign axi_awqos         = axi.awqos;
  assign axi_awatop        = axi.awatop;
  assign axi_awvalid       = axi.awvalid;
  assign axi.awready       = axi_awready;
  // Write data
  assign axi_wdata         = axi.wdata;
  assign axi_wstrb         = axi.wstrb;
  assign axi_wpoison       = axi.wpoison;
  assign axi_wlast         = axi.wlast;
  assign axi_wvalid        = axi.wvalid;
  assign axi.wready        = axi_wready;
  // Write response
  assign axi.bid           = axi_bid;
  assign axi.bresp         = axi_bresp;
  assign axi.bvalid        = axi_bvalid;
  assign axi_bready        = axi.bready;
  // Read address
  assign axi_arid          = axi.arid;
  assign axi_araddr        = axi.araddr;
  assign axi_arlen         = axi.arlen;
  assign axi_arsize        = axi.arsize;
  assign axi_arburst       = axi.arburst;
  assign axi_arlock        = axi.arlock;
  assign axi_arcache       = axi.arcache;
  assign axi_arprot        = axi.arprot;
  assign axi_arqos         = axi.arqos;
  assign axi_arvalid       = axi.arvalid;
  assign axi.arready       = axi_arready;
  // Read data
  assign axi.rid           = axi_rid;
  assign axi.rdata         = axi_rdata;
  assign axi.rresp         = axi_rresp;
  assign axi.rpoison       = axi_rpoison;
  assign axi.rlast         = axi_rlast;
  assign axi.rvalid        = axi_rvalid;
  assign axi_rready        = axi.rready;

  bsn_tgt_ni #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .FLIT_W      (FLIT_W),
      .VC_DEPTH    (VC_DEPTH),
      .TGT_ID_W    (TGT_ID_W),
      .TRK_ENTRIES (TGT_TRK_ENTRIES),
      .HI_RESERVED (TGT_HI_RESERVED),
      .EXCL_MON    (NODE_TABLE[Y*MESH_X+X].excl_mon),
      .EXCL_ENTRIES(TGT_EXCL_ENTRIES),
      .AMO_UNIT    (NODE_TABLE[Y*MESH_X+X].amo_unit)
  ) u_tgt_ni (
      .clk         (clk),
      .rst         (rst),
      .node_x      (coord_t'(X)),
      .node_y      (coord_t'(Y)),
      .fault_cfg   (fault_cfg),
      .net_in      (net_in),
      .net_out     (net_out),
      .axi         (axi),
      .lo_cap      (lo_cap),
      .dpar_en     (dpar_en),
      .dpar_err    (dpar_err),
      .hpar_en     (hpar_en),
      .hdr_err     (hdr_err),
      .hdr_err_vc  (hdr_err_vc),
      .rsp_err     (rsp_err),
      .rsp_err_vc  (rsp_err_vc),
      .inj_arm     (inj_arm),
      .inj_kind    (inj_kind),
      .inj_gran    (inj_gran),
      .inj_done    (inj_done),
      .idle        (idle),
      .pm_sleep_req(pm_sleep_req),
      .pm_sleep_ack(pm_sleep_ack),
      .pm_wake     (pm_wake)
  );

endmodule
