// bsn_ep_ini_ni_top (gate-level variant): the layout wrapper of the edge-pair bsn_ini_ni with its
// node coordinates and initiator index as inputs instead of constants, so that one netlist stands
// for all three initiator NIs in the mixed-level gate check (syn/pnr_gate.sh GATE_UNIT=ini_ni).
// Otherwise as syn/pnr/ini_ni/bsn_ep_ini_ni_top.sv: every port of the initiator NI on flat
// ports, parameters of the edge-pair top (bsn_cfg_edge_pair_pkg).
// Latency: that of bsn_ini_ni. Handshakes: AXI4 valid/ready; the links those of bsn_link_if.
module bsn_ep_ini_ni_top
  import bsn_pkg::*;
  import bsn_cfg_edge_pair_pkg::*;
#(
    parameter int unsigned X         = 0,
    parameter int unsigned Y         = 0,
    parameter int unsigned INI_INDEX = 0
) (
    // Node bypass: applied fault configuration (a register of the register block in use)
    input  byp_cfg_t                         fault_cfg,
    // Multicast: the group sets (register block copy) and a fault map in use
    input  mcast_mask_t   [MCAST_GROUPS-1:0] mcast_mask,
    input  logic                             fault_map_any,
    // Clock and synchronous reset (noc_clk)
    input  logic                             clk,
    input  logic                             rst,
    input  coord_t                           node_x,
    input  coord_t                           node_y,
    input  logic          [             3:0] ini_index,
    // AXI4 subordinate port: write address
    input  logic          [    AXI_ID_W-1:0] axi_awid,
    input  logic          [      ADDR_W-1:0] axi_awaddr,
    input  logic          [             7:0] axi_awlen,
    input  logic          [             2:0] axi_awsize,
    input  logic          [             1:0] axi_awburst,
    input  logic                             axi_awlock,
    input  logic          [             3:0] axi_awcache,
    input  logic          [             2:0] axi_awprot,
    input  logic          [             3:0] axi_awqos,
    input  logic          [             5:0] axi_awatop,
    input  logic                             axi_awvalid,
    output logic                             axi_awready,
    // AXI4 subordinate port: write data
    input  logic          [      FLIT_W-1:0] axi_wdata,
    input  logic          [    FLIT_W/8-1:0] axi_wstrb,
    input  logic          [   FLIT_W/64-1:0] axi_wpoison,
    input  logic                             axi_wlast,
    input  logic                             axi_wvalid,
    output logic                             axi_wready,
    // AXI4 subordinate port: write response
    output logic          [    AXI_ID_W-1:0] axi_bid,
    output logic          [             1:0] axi_bresp,
    output logic                             axi_bvalid,
    input  logic                             axi_bready,
    // AXI4 subordinate port: read address
    input  logic          [    AXI_ID_W-1:0] axi_arid,
    input  logic          [      ADDR_W-1:0] axi_araddr,
    input  logic          [             7:0] axi_arlen,
    input  logic          [             2:0] axi_arsize,
    input  logic          [             1:0] axi_arburst,
    input  logic                             axi_arlock,
    input  logic          [             3:0] axi_arcache,
    input  logic          [             2:0] axi_arprot,
    input  logic          [             3:0] axi_arqos,
    input  logic                             axi_arvalid,
    output logic                             axi_arready,
    // AXI4 subordinate port: read data
    output logic          [    AXI_ID_W-1:0] axi_rid,
    output logic          [      FLIT_W-1:0] axi_rdata,
    output logic          [             1:0] axi_rresp,
    output logic          [   FLIT_W/64-1:0] axi_rpoison,
    output logic                             axi_rlast,
    output logic                             axi_rvalid,
    input  logic                             axi_rready,
    // Request link into the local router: flits out, credits in
    output logic                             net_out_valid,
    output logic          [             1:0] net_out_ftype,
    output logic          [        VC_W-1:0] net_out_vc,
    output logic          [      FLIT_W-1:0] net_out_data,
    output logic          [    FLIT_W/8-1:0] net_out_side,
    output logic          [   FLIT_W/64-1:0] net_out_dpar,
    output logic          [   FLIT_W/64-1:0] net_out_poison,
    input  logic                             net_out_crd_valid,
    input  logic          [        VC_W-1:0] net_out_crd_vc,
    // Stall of the request link's output register (tile link multiplexer)
    input  logic                             net_stall,
    // Response link from the local router: flits in, credits out
    input  logic                             net_in_valid,
    input  logic          [             1:0] net_in_ftype,
    input  logic          [        VC_W-1:0] net_in_vc,
    input  logic          [      FLIT_W-1:0] net_in_data,
    input  logic          [    FLIT_W/8-1:0] net_in_side,
    input  logic          [   FLIT_W/64-1:0] net_in_dpar,
    input  logic          [   FLIT_W/64-1:0] net_in_poison,
    output logic                             net_in_crd_valid,
    output logic          [        VC_W-1:0] net_in_crd_vc,
    // Decode-error event
    output logic                             decerr_valid,
    output decerr_event_t                    decerr_info,
    // Error protection
    input  logic                             dpar_en,
    output logic                             dpar_err,
    // Header protection and error injection
    input  logic                             hpar_en,
    output logic                             hdr_err,
    output vc_t                              hdr_err_vc,
    input  logic                             inj_arm,
    input  logic          [             1:0] inj_kind,
    input  logic                             inj_gran,
    output logic                             inj_done,
    // Response timeout settings and events
    input  logic                             to_en,
    input  logic          [            15:0] to_prescale,
    input  logic          [             3:0] to_bound,
    output logic                             tmo_err,
    output vc_t                              tmo_vc,
    output logic                             late_err,
    output vc_t                              late_vc,
    // Fabric quiesce hold and drain status; sleep handshake of the local router's input link
    input  logic                             hold,
    output logic                             idle,
    output logic                             req_pending,
    input  logic                             pm_sleep_req,
    output logic                             pm_sleep_ack,
    output logic                             pm_wake
);

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (AXI_ID_W)
  ) axi ();

  bsn_link_if #(.FLIT_W(FLIT_W)) net_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) net_in ();

  // Write address
  assign axi.awid          = axi_awid;
  assign axi.awaddr        = axi_awaddr;
  assign axi.awlen         = axi_awlen;
  assign axi.awsize        = axi_awsize;
  assign axi.awburst       = axi_awburst;
  assign axi.awlock        = axi_awlock;
  assign axi.awcache       = axi_awcache;
  assign axi.awprot        = axi_awprot;
  assign axi.awqos         = axi_awqos;
  assign axi.awatop        = axi_awatop;
  assign axi.awvalid       = axi_awvalid;
  assign axi_awready       = axi.awready;
  // Write data
  assign axi.wdata         = axi_wdata;
  assign axi.wstrb         = axi_wstrb;
  assign axi.wpoison       = axi_wpoison;
  assign axi.wlast         = axi_wlast;
  assign axi.wvalid        = axi_wvalid;
  assign axi_wready        = axi.wready;
  // Write response
  assign axi_bid           = axi.bid;
  assign axi_bresp         = axi.bresp;
  assign axi_bvalid        = axi.bvalid;
  assign axi.bready        = axi_bready;
  // Read address
  assign axi.arid          = axi_arid;
  assign axi.araddr        = axi_araddr;
  assign axi.arlen         = axi_arlen;
  assign axi.arsize        = axi_arsize;
  assign axi.arburst       = axi_arburst;
  assign axi.arlock        = axi_arlock;
  assign axi.arcache       = axi_arcache;
  assign axi.arprot        = axi_arprot;
  assign axi.arqos         = axi_arqos;
  assign axi.arvalid       = axi_arvalid;
  assign axi_arready       = axi.arready;
  // Read data
  assign axi_rid           = axi.rid;
  assign axi_rdata         = axi.rdata;
  assign axi_rresp         = axi.rresp;
  assign axi_rpoison       = axi.rpoison;
  assign axi_rlast         = axi.rlast;
  assign axi_rvalid        = axi.rvalid;
  assign axi.rready        = axi_rready;
  // Request link
  assign net_out_valid     = net_out.valid;
  assign net_out_ftype     = net_out.ftype;
  assign net_out_vc        = net_out.vc;
  assign net_out_data      = net_out.data;
  assign net_out_side      = net_out.side;
  assign net_out_dpar      = net_out.dpar;
  assign net_out_poison    = net_out.poison;
  assign net_out.crd_valid = net_out_crd_valid;
  assign net_out.crd_vc    = net_out_crd_vc;
  // Response link
  assign net_in.valid      = net_in_valid;
  assign net_in.ftype      = flit_type_e'(net_in_ftype);
  assign net_in.vc         = net_in_vc;
  assign net_in.data       = net_in_data;
  assign net_in.side       = net_in_side;
  assign net_in.dpar       = net_in_dpar;
  assign net_in.poison     = net_in_poison;
  assign net_in_crd_valid  = net_in.crd_valid;
  assign net_in_crd_vc     = net_in.crd_vc;

  bsn_ini_ni #(
      .MESH_X        (MESH_X),
      .FLIT_W        (FLIT_W),
      .VC_DEPTH      (VC_DEPTH),
      .AXI_ID_W      (AXI_ID_W),
      .ROB_ENTRIES   (ROB_ENTRIES),
      .ID_TRK_ENTRIES(ID_TRK_ENTRIES),
      .NUM_REGIONS   (NUM_REGIONS),
      .REGION_TABLE  (REGION_TABLE),
      .NUM_MEM       (NUM_MEM),
      .MEM_NODES     (MEM_NODES),
      .MCAST_BASE    (MCAST_BASE),
      .INV_NODE_MASK (INV_NODE_MASK)
  ) u_ini_ni (
      .clk          (clk),
      .rst          (rst),
      .node_x       (node_x),
      .node_y       (node_y),
      .fault_cfg    (fault_cfg),
      .mcast_mask   (mcast_mask),
      .fault_map_any(fault_map_any),
      .ini_index    (ini_index),
      .axi          (axi),
      .net_out      (net_out),
      .net_stall    (net_stall),
      .net_in       (net_in),
      .decerr_valid (decerr_valid),
      .decerr_info  (decerr_info),
      .dpar_en      (dpar_en),
      .dpar_err     (dpar_err),
      .hpar_en      (hpar_en),
      .hdr_err      (hdr_err),
      .hdr_err_vc   (hdr_err_vc),
      .inj_arm      (inj_arm),
      .inj_kind     (inj_kind),
      .inj_gran     (inj_gran),
      .inj_done     (inj_done),
      .to_en        (to_en),
      .to_prescale  (to_prescale),
      .to_bound     (to_bound),
      .tmo_err      (tmo_err),
      .tmo_vc       (tmo_vc),
      .late_err     (late_err),
      .late_vc      (late_vc),
      .hold         (hold),
      .idle         (idle),
      .req_pending  (req_pending),
      .pm_sleep_req (pm_sleep_req),
      .pm_sleep_ack (pm_sleep_ack),
      .pm_wake      (pm_wake)
  );

endmodule
