// Initiator network interface: AXI4 subordinate port at the flit width on noc_clk.
//
// Function: request path (bsn_ini_req for AR and for AW: input buffer, address decode, ID
// tracker, burst splitting), reorder-slot allocation (bsn_ini_alloc, one part per cycle),
// injection (bsn_ini_inject: request queues, W path, per-VC sequencing, credits, output
// register), and the response reorder buffer (bsn_rob), which sinks the response flits of net_in
// and drives R and B. Unmapped requests are answered locally with DECERR and reported on the
// decode-error event port. Data protection: W beats get their granule parity at the W input
// (bsn_ini_inject); the reorder buffer checks R parity before its R output queue, and RPOISON is
// its stored poison OR the mismatch while dpar_en is high. Header protection: every head on
// net_in is checked (bsn_ni_hdr_check, HDR_INI); request-network flits are sunk here, and the
// reorder buffer drops a response of bad header. Response timeout: the reorder buffer expires
// slots that wait too long (SLVERR) and drops late responses (tmo_err, late_err). Multicast
// (doc/units/mcast.rst): a window write goes as one PKT_MCAST_INV packet to its group's set; its
// slot gathers one B per destination into the one B. Node coordinates and initiator index are
// constant straps, so that every initiator NI of one configuration is one module.
// Latency: AR (or AW with its first W beat one cycle later) accepted at edge t0, head flit on
// net_out from edge t0+2. Responses: see bsn_rob; dpar_err one cycle after the R handshake.
// Handshakes: AXI4 valid/ready on all channels (arready, awready, wready from flops); net_out
// sends only with a credit of its VC; net_in has no backpressure (space reserved per packet).
module bsn_ini_ni #(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned FLIT_W = 128,  // also the AXI data width
    parameter int unsigned VC_DEPTH = 4,
    parameter int unsigned AXI_ID_W = 8,
    parameter int unsigned ROB_ENTRIES = 64,
    parameter int unsigned ID_TRK_ENTRIES = 16,
    parameter int unsigned NUM_REGIONS = 2,
    parameter bsn_pkg::region_t [NUM_REGIONS-1:0] REGION_TABLE = '0,
    parameter int unsigned NUM_MEM = 4,
    parameter bsn_pkg::node_id_t [NUM_MEM-1:0] MEM_NODES = '0,
    // Multicast window base and the nodes with an invalidation port (none: no window)
    parameter bsn_pkg::addr_t MCAST_BASE = '0,
    parameter bsn_pkg::mcast_mask_t INV_NODE_MASK = '0
) (
    // Clock and synchronous reset
    input  logic                                               clk,
    input  logic                                               rst,
    // Straps, constant: this node's coordinates (inside the mesh) and the initiator index
    // reported in decode-error events
    input  bsn_pkg::coord_t                                    node_x,
    input  bsn_pkg::coord_t                                    node_y,
    input  logic                   [                      3:0] ini_index,
    // Applied node-bypass fault configuration (noc_clk register, static while traffic flows)
    input  bsn_pkg::byp_cfg_t                                  fault_cfg = '0,
    // Multicast (noc_clk): the group sets (register block copy), and a fault map in use
    input  bsn_pkg::mcast_mask_t   [bsn_pkg::MCAST_GROUPS-1:0] mcast_mask = '0,
    input  logic                                               fault_map_any = 1'b0,
    // AXI4 subordinate port (ADDR_W = bsn_pkg::ADDR_W, DATA_W = FLIT_W)
           bsn_axi_if.sub                                      axi,
    // Request flits into the local router
           bsn_link_if.tx                                      net_out,
    // Stall of net_out (tile link multiplexer): the output register keeps its flit
    input  logic                                               net_stall = 1'b0,
    // Response flits from the local router
           bsn_link_if.rx                                      net_in,
    // Decode-error event: one-cycle pulse per unmapped AXI request
    output logic                                               decerr_valid,
    output bsn_pkg::decerr_event_t                             decerr_info,
    // Error protection (noc_clk): data parity check enable, R data parity error pulse
    input  logic                                               dpar_en,
    output logic                                               dpar_err,
    // Header protection (noc_clk): check enable, header error event (HDR_INI pulse) and its VC
    input  logic                                               hpar_en = 1'b1,
    output logic                                               hdr_err,
    output bsn_pkg::vc_t                                       hdr_err_vc,
    // Error injection (noc_clk): arm pulse for this NI, kind, granule; done pulse
    input  logic                                               inj_arm = 1'b0,
    input  logic                   [                      1:0] inj_kind = '0,
    input  logic                                               inj_gran = 1'b0,
    output logic                                               inj_done,
    // Response timeout (noc_clk): enable, prescaler, bound; TIMEOUT and LATE event pulses with
    // the VC of the request (TIMEOUT) or of the late response (LATE)
    input  logic                                               to_en = 1'b0,
    input  logic                   [                     15:0] to_prescale = '0,
    input  logic                   [                      3:0] to_bound = '0,
    output logic                                               tmo_err,
    output bsn_pkg::vc_t                                       tmo_vc,
    output logic                                               late_err,
    output bsn_pkg::vc_t                                       late_vc,
    // Fabric quiesce: hold new AXI requests; idle (registered, nothing outstanding or in
    // flight); an AR or AW request at the AXI port (held or not)
    input  logic                                               hold = 1'b0,
    output logic                                               idle,
    output logic                                               req_pending,
    // Sleep handshake of the local router's input link L (this NI transmits; bsn_pm_if signals)
    input  logic                                               pm_sleep_req = 1'b0,
    output logic                                               pm_sleep_ack,
    output logic                                               pm_wake
);
  import bsn_pkg::*;

  localparam int unsigned ParN = bsn_ras_pkg::grans(FLIT_W);

  // Node-bypass fault configuration and map flag, registered here so that the input port is on
  // no path. They change only while the fabric is quiesced and drained: the routers use a new
  // map from the cycle after it is applied, this copy from the cycle after that, in which hold
  // falls at the earliest; AxREADY rises a cycle later and a taken request is decoded from its
  // input-buffer entry one cycle after that, so no request is routed under an old copy.
  byp_cfg_t fault_cfg_q;
  logic     fault_any_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_cfg_q <= '0;
      fault_any_q <= 1'b0;
    end else begin
      fault_cfg_q <= fault_cfg;
      fault_any_q <= fault_map_any;
    end
  end

  // Data protection of the R beat at the reorder buffer output, per granule: stored poison,
  // parity mismatch (compared in the reorder buffer), mismatch with the check enabled.
  logic [ParN-1:0] r_poison_carried;
  logic [ParN-1:0] r_par_mismatch;
  logic [ParN-1:0] r_par_err;
  logic            dpar_err_q;

  // Slot interface between the request path and the reorder buffer.
  bsn_rob_if #(
      .ENTRIES(ROB_ENTRIES),
      .ID_W   (AXI_ID_W),
      .STREAMS(ID_TRK_ENTRIES)
  ) rob_slot ();

  // -----------------------------------------------------------------------------------------
  // Read and write request paths
  // -----------------------------------------------------------------------------------------
  logic                                     rd_req;
  logic                                     rd_gnt;
  req_hdr_t                                 rd_hdr;
  logic        [              AXI_ID_W-1:0] rd_id;
  logic                                     rd_vc_class;
  logic                                     rd_decerr;
  logic                                     rd_refused;
  logic                                     rd_first;
  logic                                     rd_last;
  logic        [                       1:0] rdq_full;
  logic                                     ar_accept;
  logic                                     rd_buf_empty;
  logic                                     wr_buf_empty;
  logic                                     net_hold;
  logic                                     flit_ready;
  logic                                     inj_idle;
  logic                                     rob_free;
  logic                                     idle_q;

  logic                                     wr_req;
  logic                                     wr_gnt;
  req_hdr_t                                 wr_hdr;
  logic        [              AXI_ID_W-1:0] wr_id;
  logic                                     wr_vc_class;
  logic                                     wr_decerr;
  logic                                     wr_refused;
  logic                                     wr_first;
  logic                                     wr_last;
  logic                                     wr_rslot;
  logic                                     rd_rslot;
  logic        [              AXI_ID_W-1:0] x_id;
  logic                                     x_hit;
  logic                                     x_amo;
  logic                                     x_free;
  logic        [$clog2(ID_TRK_ENTRIES)-1:0] x_idx;
  // Cross ports: the write path looks up and allocates in the read path's tracker; the read path
  // looks up the write path's tracker (held by the W slot of an atomic that returns R)
  logic        [              AXI_ID_W-1:0] rd_x_id;
  // Input buffers of the two request paths, for the registered cross compares
  logic                                     rd_x_sel;
  logic        [              AXI_ID_W-1:0] rd_x_buf_id_0;
  logic        [              AXI_ID_W-1:0] rd_x_buf_id_1;
  logic        [                       1:0] rd_x_buf_we;
  logic        [              AXI_ID_W-1:0] rd_x_buf_wr_id;
  logic                                     wr_x_sel;
  logic        [              AXI_ID_W-1:0] wr_x_buf_id_0;
  logic        [              AXI_ID_W-1:0] wr_x_buf_id_1;
  logic        [                       1:0] wr_x_buf_we;
  logic        [              AXI_ID_W-1:0] wr_x_buf_wr_id;
  logic                                     rd_x_hit;
  logic                                     rd_x_amo;
  logic                                     unused_rd_xs_amo_r;
  logic                                     unused_wr_xs_amo;
  logic                                     unused_rd_x_alloc;
  logic                                     unused_rd_x_class;
  logic                                     unused_wr_xs_free;
  logic        [$clog2(ID_TRK_ENTRIES)-1:0] unused_wr_xs_idx;
  logic                                     x_alloc;
  logic                                     x_class;
  logic                                     wrq_full;
  logic                                     aw_accept;
  // Error kinds of local errors, and the multicast part of the write path
  logic        [   bsn_pkg::ERR_KIND_W-1:0] rd_err_kind;
  logic        [   bsn_pkg::ERR_KIND_W-1:0] wr_err_kind;
  logic                                     wr_mc;
  mcast_mask_t                              wr_mc_set;
  logic        [                       4:0] wr_bcnt;
  logic                                     unused_rd_mc;
  logic                                     unused_rd_unroll;
  logic                                     wr_unroll;
  mcast_mask_t                              unused_rd_mc_set;
  logic        [                       4:0] unused_rd_bcnt;

  bsn_ini_req #(
      .MESH_X        (MESH_X),
      .AXI_ID_W      (AXI_ID_W),
      .ROB_ENTRIES   (ROB_ENTRIES),
      .ID_TRK_ENTRIES(ID_TRK_ENTRIES),
      .IS_WRITE      (1'b0),
      .NUM_REGIONS   (NUM_REGIONS),
      .REGION_TABLE  (REGION_TABLE),
      .NUM_MEM       (NUM_MEM),
      .MEM_NODES     (MEM_NODES),
      .MCAST_BASE    (MCAST_BASE),
      .INV_NODE_MASK (INV_NODE_MASK),
      .VC_DEPTH      (VC_DEPTH),
      .FLIT_W        (FLIT_W)
  ) u_rd_req (
      .clk          (clk),
      .rst          (rst),
      .node_x       (node_x),
      .node_y       (node_y),
      .fault_cfg    (fault_cfg_q),
      .mcast_mask   (mcast_mask),
      .fault_map_any(1'b0),
      .ax_valid     (axi.arvalid),
      .ax_ready     (axi.arready),
      .ax_id        (axi.arid),
      .ax_addr      (axi.araddr),
      .ax_len       (axi.arlen),
      .ax_size      (axi.arsize),
      .ax_burst     (axi.arburst),
      .ax_lock      (axi.arlock),
      .ax_cache     (axi.arcache),
      .ax_prot      (axi.arprot),
      .ax_qos       (axi.arqos),
      .ax_atop      (6'd0),
      .ax_accept    (ar_accept),
      .q_full       (rdq_full),
      .alloc_req    (rd_req),
      .alloc_gnt    (rd_gnt),
      .alloc_slot   (rob_slot.free_slot),
      .alloc_gen    (rob_slot.free_gen),
      .pkt_hdr      (rd_hdr),
      .pkt_id       (rd_id),
      .pkt_vc_class (rd_vc_class),
      .pkt_decerr   (rd_decerr),
      .pkt_refused  (rd_refused),
      .pkt_first    (rd_first),
      .pkt_last     (rd_last),
      .pkt_rslot    (rd_rslot),
      .pkt_err_kind (rd_err_kind),
      .pkt_mc       (unused_rd_mc),
      .pkt_mc_set   (unused_rd_mc_set),
      .pkt_unroll   (unused_rd_unroll),
      .pkt_bcnt     (unused_rd_bcnt),
      .x_id         (rd_x_id),
      .x_sel        (rd_x_sel),
      .x_buf_id_0   (rd_x_buf_id_0),
      .x_buf_id_1   (rd_x_buf_id_1),
      .x_buf_we     (rd_x_buf_we),
      .x_buf_wr_id  (rd_x_buf_wr_id),
      .x_hit        (rd_x_hit),
      .x_amo        (rd_x_amo),
      .x_free       (1'b0),
      .x_idx        ('0),
      .x_alloc      (unused_rd_x_alloc),
      .x_class      (unused_rd_x_class),
      .xs_id        (x_id),
      .xs_sel       (wr_x_sel),
      .xs_buf_id_0  (wr_x_buf_id_0),
      .xs_buf_id_1  (wr_x_buf_id_1),
      .xs_buf_we    (wr_x_buf_we),
      .xs_buf_wr_id (wr_x_buf_wr_id),
      .xs_hit       (x_hit),
      .xs_amo       (x_amo),
      .xs_amo_r     (unused_rd_xs_amo_r),
      .xs_free      (x_free),
      .xs_idx       (x_idx),
      .xs_alloc     (x_alloc),
      .xs_class     (x_class),
      .retire_valid (rob_slot.retire_r_valid),
      .retire_stream(rob_slot.retire_r_stream),
      .hold         (hold),
      .buf_empty    (rd_buf_empty)
  );

  bsn_ini_req #(
      .MESH_X        (MESH_X),
      .AXI_ID_W      (AXI_ID_W),
      .ROB_ENTRIES   (ROB_ENTRIES),
      .ID_TRK_ENTRIES(ID_TRK_ENTRIES),
      .IS_WRITE      (1'b1),
      .NUM_REGIONS   (NUM_REGIONS),
      .REGION_TABLE  (REGION_TABLE),
      .NUM_MEM       (NUM_MEM),
      .MEM_NODES     (MEM_NODES),
      .MCAST_BASE    (MCAST_BASE),
      .INV_NODE_MASK (INV_NODE_MASK),
      .VC_DEPTH      (VC_DEPTH),
      .FLIT_W        (FLIT_W)
  ) u_wr_req (
      .clk          (clk),
      .rst          (rst),
      .node_x       (node_x),
      .node_y       (node_y),
      .fault_cfg    (fault_cfg_q),
      .mcast_mask   (mcast_mask),
      .fault_map_any(fault_any_q),
      .ax_valid     (axi.awvalid),
      .ax_ready     (axi.awready),
      .ax_id        (axi.awid),
      .ax_addr      (axi.awaddr),
      .ax_len       (axi.awlen),
      .ax_size      (axi.awsize),
      .ax_burst     (axi.awburst),
      .ax_lock      (axi.awlock),
      .ax_cache     (axi.awcache),
      .ax_prot      (axi.awprot),
      .ax_qos       (axi.awqos),
      .ax_atop      (axi.awatop),
      .ax_accept    (aw_accept),
      .q_full       ({wrq_full, wrq_full}),
      .alloc_req    (wr_req),
      .alloc_gnt    (wr_gnt),
      .alloc_slot   (rob_slot.free_slot),
      .alloc_gen    (rob_slot.free_gen),
      .pkt_hdr      (wr_hdr),
      .pkt_id       (wr_id),
      .pkt_vc_class (wr_vc_class),
      .pkt_decerr   (wr_decerr),
      .pkt_refused  (wr_refused),
      .pkt_first    (wr_first),
      .pkt_last     (wr_last),
      .pkt_rslot    (wr_rslot),
      .pkt_err_kind (wr_err_kind),
      .pkt_mc       (wr_mc),
      .pkt_mc_set   (wr_mc_set),
      .pkt_unroll   (wr_unroll),
      .pkt_bcnt     (wr_bcnt),
      .x_id         (x_id),
      .x_sel        (wr_x_sel),
      .x_buf_id_0   (wr_x_buf_id_0),
      .x_buf_id_1   (wr_x_buf_id_1),
      .x_buf_we     (wr_x_buf_we),
      .x_buf_wr_id  (wr_x_buf_wr_id),
      .x_hit        (x_hit),
      .x_amo        (x_amo),
      .x_free       (x_free),
      .x_idx        (x_idx),
      .x_alloc      (x_alloc),
      .x_class      (x_class),
      .xs_id        (rd_x_id),
      .xs_sel       (rd_x_sel),
      .xs_buf_id_0  (rd_x_buf_id_0),
      .xs_buf_id_1  (rd_x_buf_id_1),
      .xs_buf_we    (rd_x_buf_we),
      .xs_buf_wr_id (rd_x_buf_wr_id),
      .xs_hit       (rd_x_hit),
      .xs_amo       (unused_wr_xs_amo),
      .xs_amo_r     (rd_x_amo),
      .xs_free      (unused_wr_xs_free),
      .xs_idx       (unused_wr_xs_idx),
      .xs_alloc     (1'b0),
      .xs_class     (1'b0),
      .retire_valid (rob_slot.retire_b_valid),
      .retire_stream(rob_slot.retire_b_stream),
      .hold         (hold),
      .buf_empty    (wr_buf_empty)
  );

  // The read path never has an atomic part; it looks up the write tracker only for the W slot
  // of an atomic that returns R.
  logic unused_rd;
  assign unused_rd = ^{rd_rslot, unused_rd_x_alloc, unused_rd_x_class, unused_rd_xs_amo_r,
                       unused_wr_xs_amo, unused_wr_xs_free, unused_wr_xs_idx, unused_rd_mc,
                       unused_rd_mc_set, unused_rd_bcnt, unused_rd_unroll};

  // -----------------------------------------------------------------------------------------
  // Slot allocation
  // -----------------------------------------------------------------------------------------
  bsn_ini_alloc #(
      .AXI_ID_W      (AXI_ID_W),
      .ID_TRK_ENTRIES(ID_TRK_ENTRIES)
  ) u_alloc (
      .clk         (clk),
      .rst         (rst),
      .ini_index   (ini_index),
      .rd_req      (rd_req),
      .rd_gnt      (rd_gnt),
      .rd_hdr      (rd_hdr),
      .rd_id       (rd_id),
      .rd_decerr   (rd_decerr),
      .rd_refused  (rd_refused),
      .rd_first    (rd_first),
      .rd_last     (rd_last),
      .rd_vc_class (rd_vc_class),
      .rd_err_kind (rd_err_kind),
      .wr_req      (wr_req),
      .wr_gnt      (wr_gnt),
      .wr_hdr      (wr_hdr),
      .wr_id       (wr_id),
      .wr_decerr   (wr_decerr),
      .wr_refused  (wr_refused),
      .wr_first    (wr_first),
      .wr_last     (wr_last),
      .wr_rslot    (wr_rslot),
      .wr_vc_class (wr_vc_class),
      .wr_err_kind (wr_err_kind),
      .wr_bcnt     (wr_bcnt),
      .free_valid  (rob_slot.free_valid),
      .alloc_valid (rob_slot.alloc_valid),
      .alloc_write (rob_slot.alloc_write),
      .alloc_id    (rob_slot.alloc_id),
      .alloc_stream(rob_slot.alloc_stream),
      .alloc_len   (rob_slot.alloc_len),
      .alloc_last  (rob_slot.alloc_last),
      .alloc_decerr(rob_slot.alloc_decerr),
      .alloc_slverr(rob_slot.alloc_slverr),
      .alloc_vc    (rob_slot.alloc_vc),
      .alloc_bcnt  (rob_slot.alloc_bcnt),
      .decerr_valid(decerr_valid),
      .decerr_info (decerr_info)
  );

  // -----------------------------------------------------------------------------------------
  // Injection and W path
  // -----------------------------------------------------------------------------------------
  bsn_ini_inject #(
      .MESH_X     (MESH_X),
      .FLIT_W     (FLIT_W),
      .VC_DEPTH   (VC_DEPTH),
      .ROB_ENTRIES(ROB_ENTRIES)
  ) u_inject (
      .clk         (clk),
      .rst         (rst),
      .fault_cfg   (fault_cfg_q),
      .rd_push     (rd_gnt && !rd_decerr),
      .rd_vc_class (rd_vc_class),
      .rd_hdr      (rd_hdr),
      .rdq_full    (rdq_full),
      .wr_push     (wr_gnt && !wr_rslot),
      .wr_vc_class (wr_vc_class),
      .wr_decerr   (wr_decerr),
      .wr_hdr      (wr_hdr),
      .wr_mc       (wr_mc),
      .wr_unroll   (wr_mc && wr_unroll),
      .wr_mc_set   (wr_mc_set),
      .wrq_full    (wrq_full),
      .aw_accept   (aw_accept),
      .w_valid     (axi.wvalid),
      .w_ready     (axi.wready),
      .w_data      (axi.wdata),
      .w_strb      (axi.wstrb),
      .w_last      (axi.wlast),
      .w_poison    (axi.wpoison),
      .out_valid   (net_out.valid),
      .out_ftype   (net_out.ftype),
      .out_vc      (net_out.vc),
      .out_data    (net_out.data),
      .out_side    (net_out.side),
      .out_dpar    (net_out.dpar),
      .out_poison  (net_out.poison),
      .crd_valid   (net_out.crd_valid),
      .crd_vc      (net_out.crd_vc),
      .lerr_valid  (rob_slot.lerr_valid),
      .lerr_slot   (rob_slot.lerr_slot),
      .wtaken_valid(rob_slot.wtaken_valid),
      .wtaken_slot (rob_slot.wtaken_slot),
      .net_hold    (net_hold),
      .net_stall   (net_stall),
      .flit_ready  (flit_ready),
      .inj_idle    (inj_idle),
      .inj_arm     (inj_arm),
      .inj_kind    (inj_kind),
      .inj_gran    (inj_gran),
      .inj_done    (inj_done)
  );

  // -----------------------------------------------------------------------------------------
  // Response ejection: header check, and the sink of request-network flits
  // -----------------------------------------------------------------------------------------
  // Every head on net_in is checked (hpar, tpar, destination, packet type and VC of the response
  // network). rsp_hdr_bad is valid with the head flit of a response on net_in: the reorder
  // buffer's ingress drops that packet (its transaction then completes by the response timeout).
  logic rsp_hdr_bad;
  logic head_bad;
  logic head_in;

  assign head_in = net_in.valid && flit_is_head(net_in.ftype);

  bsn_ni_hdr_check #(
      .IS_RSP(1'b1)
  ) u_hdr_check (
      .clk       (clk),
      .rst       (rst),
      .node_x    (node_x),
      .node_y    (node_y),
      .hpar_en   (hpar_en),
      .hdr       (HDR_W'(net_in.data[RSP_HDR_USED_W-1:0])),
      .hdr_vc    (net_in.vc),
      .check_fire(head_in),
      .hdr_bad   (head_bad),
      .err_valid (hdr_err),
      .err_vc    (hdr_err_vc)
  );

  assign rsp_hdr_bad = head_in && head_bad && (net_in.vc >= vc_t'(VCS_PER_VNET));

  // A request-network flit here (a request with a corrupted destination) never reaches the
  // reorder buffer: it is taken on arrival and its credit returned one cycle later, like the
  // reorder buffer's own credits, which are for flits of other cycles (one flit per cycle on
  // net_in), so the two returns never coincide.
  bsn_link_if #(.FLIT_W(FLIT_W)) rob_in ();
  logic req_flit;
  logic sink_crd_q;
  vc_t  sink_vc_q;

  assign req_flit         = net_in.valid && (net_in.vc < vc_t'(VCS_PER_VNET));
  assign rob_in.valid     = net_in.valid && !req_flit;
  assign rob_in.ftype     = net_in.ftype;
  assign rob_in.vc        = net_in.vc;
  assign rob_in.data      = net_in.data;
  assign rob_in.side      = net_in.side;
  assign rob_in.dpar      = net_in.dpar;
  assign rob_in.poison    = net_in.poison;
  assign net_in.crd_valid = rob_in.crd_valid || sink_crd_q;
  assign net_in.crd_vc    = sink_crd_q ? sink_vc_q : rob_in.crd_vc;

  always_ff @(posedge clk) begin
    if (rst) begin
      sink_crd_q <= 1'b0;
    end else begin
      sink_crd_q <= req_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (req_flit) begin
      sink_vc_q <= net_in.vc;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Response reorder buffer
  // -----------------------------------------------------------------------------------------
  bsn_rob #(
      .ENTRIES(ROB_ENTRIES),
      .FLIT_W (FLIT_W),
      .ID_W   (AXI_ID_W),
      .STREAMS(ID_TRK_ENTRIES)
  ) u_rob (
      .clk            (clk),
      .rst            (rst),
      .slot           (rob_slot),
      .net_in         (rob_in),
      .rid            (axi.rid),
      .rdata          (axi.rdata),
      .rresp          (axi.rresp),
      .rpoison_carried(r_poison_carried),
      .rpar_mismatch  (r_par_mismatch),
      .rlast          (axi.rlast),
      .rvalid         (axi.rvalid),
      .rready         (axi.rready),
      .bid            (axi.bid),
      .bresp          (axi.bresp),
      .bvalid         (axi.bvalid),
      .bready         (axi.bready),
      .all_free       (rob_free),
      .hdr_bad        (rsp_hdr_bad),
      .to_en          (to_en),
      .to_prescale    (to_prescale),
      .to_bound       (to_bound),
      .tmo_valid      (tmo_err),
      .tmo_vc         (tmo_vc),
      .late_valid     (late_err),
      .late_vc        (late_vc)
  );

  // R data parity check toward the agent (DATA_R). The XOR tree and the compare run in the
  // reorder buffer on the RAM or bypass beat in the cycle it enters the R output queue, at least
  // a cycle before R shows it, so the port sees a register: RPOISON is the queue entry's stored
  // poison OR its stored mismatch while the check is enabled. The enable is applied here, so that
  // dpar_en acts on the beat that R shows in the same cycle. The error pulse is registered, one
  // cycle after each R handshake with a mismatch.
  assign r_par_err   = r_par_mismatch & {ParN{dpar_en}};
  assign axi.rpoison = r_poison_carried | r_par_err;

  always_ff @(posedge clk) begin
    if (rst) begin
      dpar_err_q <= 1'b0;
    end else begin
      dpar_err_q <= axi.rvalid && axi.rready && (r_par_err != '0);
    end
  end

  assign dpar_err = dpar_err_q;

  // -----------------------------------------------------------------------------------------
  // Sleep handshake with the local router, and the drain status
  // -----------------------------------------------------------------------------------------
  bsn_pm_nbr u_pm (
      .clk       (clk),
      .rst       (rst),
      .sleep_req (pm_sleep_req),
      .sleep_ack (pm_sleep_ack),
      .wake      (pm_wake),
      .link_valid(net_out.valid),
      .want      (flit_ready),
      .hold      (net_hold)
  );

  // Idle: every reorder slot free (every R and B handed over), both request buffers and the
  // injection stage empty, no request taken in this cycle, no response flit arriving and no
  // credit owed to the router.
  always_ff @(posedge clk) begin
    if (rst) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= rob_free && rd_buf_empty && wr_buf_empty && inj_idle && !ar_accept &&
                !aw_accept && !net_in.valid && !net_in.crd_valid;
    end
  end

  assign idle        = idle_q;
  assign req_pending = axi.arvalid || axi.awvalid;

endmodule
