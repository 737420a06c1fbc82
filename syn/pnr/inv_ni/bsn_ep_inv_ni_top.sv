// bsn_ep_inv_ni_top: flat-port wrapper of one edge-pair bsn_inv_ni with its bsn_tile_link_mux
// for its layout.
// Function: brings the tile's local link (toward the node-bypass multiplexer and the router), the
// initiator NI's link (its output register and its response input) with its stall, the
// invalidation NI's write-only AXI4 manager port and every other port of the two (error
// protection, header check, drain status, sleep handshake, node bypass configuration) out to
// flat ports. Parameters: as the edge-pair top instantiates them (bsn_cfg_edge_pair_pkg): the
// tile at node (0, 0), 64-bit flits, 2-flit VCs; the three edge-pair tiles differ only in node.
// Latency: that of bsn_inv_ni and bsn_tile_link_mux. Handshakes: AXI4 valid/ready; the links
// those of bsn_link_if.
module bsn_ep_inv_ni_top
  import bsn_pkg::*;
  import bsn_cfg_edge_pair_pkg::*;
#(
    parameter int unsigned X = 0,
    parameter int unsigned Y = 0
) (
    // Node bypass: applied fault configuration (a register of the register block in use)
    input  byp_cfg_t                 fault_cfg,
    // Clock and synchronous reset (noc_clk)
    input  logic                     clk,
    input  logic                     rst,
    // Local link into the router: flits out, credits in
    output logic                     rtr_in_valid,
    output logic     [          1:0] rtr_in_ftype,
    output logic     [     VC_W-1:0] rtr_in_vc,
    output logic     [   FLIT_W-1:0] rtr_in_data,
    output logic     [ FLIT_W/8-1:0] rtr_in_side,
    output logic     [FLIT_W/64-1:0] rtr_in_dpar,
    output logic     [FLIT_W/64-1:0] rtr_in_poison,
    input  logic                     rtr_in_crd_valid,
    input  logic     [     VC_W-1:0] rtr_in_crd_vc,
    // Local link from the router: flits in, credits out
    input  logic                     rtr_out_valid,
    input  logic     [          1:0] rtr_out_ftype,
    input  logic     [     VC_W-1:0] rtr_out_vc,
    input  logic     [   FLIT_W-1:0] rtr_out_data,
    input  logic     [ FLIT_W/8-1:0] rtr_out_side,
    input  logic     [FLIT_W/64-1:0] rtr_out_dpar,
    input  logic     [FLIT_W/64-1:0] rtr_out_poison,
    output logic                     rtr_out_crd_valid,
    output logic     [     VC_W-1:0] rtr_out_crd_vc,
    // Initiator NI's request flits (its output register), credits to it
    input  logic                     ini_out_valid,
    input  logic     [          1:0] ini_out_ftype,
    input  logic     [     VC_W-1:0] ini_out_vc,
    input  logic     [   FLIT_W-1:0] ini_out_data,
    input  logic     [ FLIT_W/8-1:0] ini_out_side,
    input  logic     [FLIT_W/64-1:0] ini_out_dpar,
    input  logic     [FLIT_W/64-1:0] ini_out_poison,
    output logic                     ini_out_crd_valid,
    output logic     [     VC_W-1:0] ini_out_crd_vc,
    // Response flits to the initiator NI, its credits in
    output logic                     ini_in_valid,
    output logic     [          1:0] ini_in_ftype,
    output logic     [     VC_W-1:0] ini_in_vc,
    output logic     [   FLIT_W-1:0] ini_in_data,
    output logic     [ FLIT_W/8-1:0] ini_in_side,
    output logic     [FLIT_W/64-1:0] ini_in_dpar,
    output logic     [FLIT_W/64-1:0] ini_in_poison,
    input  logic                     ini_in_crd_valid,
    input  logic     [     VC_W-1:0] ini_in_crd_vc,
    output logic                     ini_stall,
    // AXI4 manager port, write channels: write address
    output logic                     axi_awid,
    output logic     [   ADDR_W-1:0] axi_awaddr,
    output logic     [          7:0] axi_awlen,
    output logic     [          2:0] axi_awsize,
    output logic     [          1:0] axi_awburst,
    output logic     [          3:0] axi_awcache,
    output logic     [          2:0] axi_awprot,
    output logic     [          3:0] axi_awqos,
    output logic                     axi_awvalid,
    input  logic                     axi_awready,
    // Write data
    output logic     [   FLIT_W-1:0] axi_wdata,
    output logic     [ FLIT_W/8-1:0] axi_wstrb,
    output logic     [FLIT_W/64-1:0] axi_wpoison,
    output logic                     axi_wlast,
    output logic                     axi_wvalid,
    input  logic                     axi_wready,
    // Write response
    input  logic                     axi_bid,
    input  logic     [          1:0] axi_bresp,
    input  logic                     axi_bvalid,
    output logic                     axi_bready,
    // Error protection
    input  logic                     dpar_en,
    output logic                     dpar_err,
    input  logic                     hpar_en,
    output logic                     hdr_err,
    output vc_t                      hdr_err_vc,
    // Drain status; sleep handshake of the local router's input link
    output logic                     idle,
    output logic                     mux_idle,
    input  logic                     pm_sleep_req,
    output logic                     pm_sleep_ack,
    output logic                     pm_wake
);

  bsn_link_if #(.FLIT_W(FLIT_W)) rtr_in ();
  bsn_link_if #(.FLIT_W(FLIT_W)) rtr_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) ini_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) ini_in ();
  bsn_link_if #(.FLIT_W(FLIT_W)) inv_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) inv_in ();
  logic inv_stall;

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (1)
  ) axi ();

  // Local link and the initiator NI's link
  assign rtr_in_valid      = rtr_in.valid;
  assign rtr_in_ftype      = rtr_in.ftype;
  assign rtr_in_vc         = rtr_in.vc;
  assign rtr_in_data       = rtr_in.data;
  assign rtr_in_side       = rtr_in.side;
  assign rtr_in_dpar       = rtr_in.dpar;
  assign rtr_in_poison     = rtr_in.poison;
  assign rtr_in.crd_valid  = rtr_in_crd_valid;
  assign rtr_in.crd_vc     = rtr_in_crd_vc;
  assign rtr_out.valid     = rtr_out_valid;
  assign rtr_out.ftype     = flit_type_e'(rtr_out_ftype);
  assign rtr_out.vc        = rtr_out_vc;
  assign rtr_out.data      = rtr_out_data;
  assign rtr_out.side      = rtr_out_side;
  assign rtr_out.dpar      = rtr_out_dpar;
  assign rtr_out.poison    = rtr_out_poison;
  assign rtr_out_crd_valid = rtr_out.crd_valid;
  assign rtr_out_crd_vc    = rtr_out.crd_vc;
  assign ini_out.valid     = ini_out_valid;
  assign ini_out.ftype     = flit_type_e'(ini_out_ftype);
  assign ini_out.vc        = ini_out_vc;
  assign ini_out.data      = ini_out_data;
  assign ini_out.side      = ini_out_side;
  assign ini_out.dpar      = ini_out_dpar;
  assign ini_out.poison    = ini_out_poison;
  assign ini_out_crd_valid = ini_out.crd_valid;
  assign ini_out_crd_vc    = ini_out.crd_vc;
  assign ini_in_valid      = ini_in.valid;
  assign ini_in_ftype      = ini_in.ftype;
  assign ini_in_vc         = ini_in.vc;
  assign ini_in_data       = ini_in.data;
  assign ini_in_side       = ini_in.side;
  assign ini_in_dpar       = ini_in.dpar;
  assign ini_in_poison     = ini_in.poison;
  assign ini_in.crd_valid  = ini_in_crd_valid;
  assign ini_in.crd_vc     = ini_in_crd_vc;
  // AXI write channels; the read channels of the NI's port are tied off inside it
  assign axi_awid          = axi.awid;
  assign axi_awaddr        = axi.awaddr;
  assign axi_awlen         = axi.awlen;
  assign axi_awsize        = axi.awsize;
  assign axi_awburst       = axi.awburst;
  assign axi_awcache       = axi.awcache;
  assign axi_awprot        = axi.awprot;
  assign axi_awqos         = axi.awqos;
  assign axi_awvalid       = axi.awvalid;
  assign axi.awready       = axi_awready;
  assign axi_wdata         = axi.wdata;
  assign axi_wstrb         = axi.wstrb;
  assign axi_wpoison       = axi.wpoison;
  assign axi_wlast         = axi.wlast;
  assign axi_wvalid        = axi.wvalid;
  assign axi.wready        = axi_wready;
  assign axi.bid           = axi_bid;
  assign axi.bresp         = axi_bresp;
  assign axi.bvalid        = axi_bvalid;
  assign axi_bready        = axi.bready;
  assign axi.arready       = 1'b0;
  assign axi.rid           = '0;
  assign axi.rdata         = '0;
  assign axi.rresp         = '0;
  assign axi.rpoison       = '0;
  assign axi.rlast         = 1'b0;
  assign axi.rvalid        = 1'b0;

  logic unused_axi;
  assign unused_axi = ^{axi.awlock, axi.awatop, axi.arid, axi.araddr, axi.arlen, axi.arsize,
                        axi.arburst, axi.arlock, axi.arcache, axi.arprot, axi.arqos, axi.arvalid,
                        axi.rready};

  bsn_inv_ni #(
      .MESH_X  (MESH_X),
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH)
  ) u_inv_ni (
      .clk         (clk),
      .rst         (rst),
      .node_x      (coord_t'(X)),
      .node_y      (coord_t'(Y)),
      .fault_cfg   (fault_cfg),
      .net_in      (inv_in),
      .net_out     (inv_out),
      .net_stall   (inv_stall),
      .axi         (axi),
      .dpar_en     (dpar_en),
      .dpar_err    (dpar_err),
      .hpar_en     (hpar_en),
      .hdr_err     (hdr_err),
      .hdr_err_vc  (hdr_err_vc),
      .idle        (idle),
      .pm_sleep_req(pm_sleep_req),
      .pm_sleep_ack(pm_sleep_ack),
      .pm_wake     (pm_wake)
  );

  bsn_tile_link_mux #(
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH),
      .INV_PORT(1'b1)
  ) u_tile_link_mux (
      .clk      (clk),
      .rst      (rst),
      .rtr_in   (rtr_in),
      .rtr_out  (rtr_out),
      .ini_out  (ini_out),
      .ini_in   (ini_in),
      .ini_stall(ini_stall),
      .inv_out  (inv_out),
      .inv_in   (inv_in),
      .inv_stall(inv_stall),
      .idle     (mux_idle)
  );

endmodule
