// bsn_inv_ni: invalidation NI of a core-cluster tile (multicast document, invalidation port):
// request packets of the tile's local link to a write-only AXI4 manager port, B responses to
// the response network, on noc_clk at the flit width.
// Function: the target NI's ejection in its invalidation form (bsn_tgt_eject, INV_PORT) takes
// multicast invalidations (PKT_MCAST_INV) and the unrolled unicast copies (PKT_WR_REQ) from both
// request VCs; a packet is accepted whole only when a tracker entry (OUTSTANDING writes, B in
// order), AW queue room and write data space for its beats are free, so its flits always drain
// into the NI's own buffer and ejection never waits on the network. AW: AWID 0, AWADDR and AWLEN
// from the header (a multicast header's slot offset << 3 and len), AWSIZE from the header (the
// flit width for a multicast), INCR, AWCACHE 0, AWPROT 0, AWQOS = {qos, 2'b00}. W beats leave
// the target NI's write data buffer after their AW (bsn_tgt_wdb) through the data parity check
// (bsn_par_check: WPOISON). Each B becomes a one-flit PKT_WR_RSP to the request's source with
// its tag, stream, gen and BRESP, from the target NI's response path (bsn_tgt_rsp, B only).
// Latency: head flit on net_in to AWVALID 2 cycles (64-bit flits and a unicast copy: from its
// second header flit); B handshake to the response flit on net_out 2 cycles at the earliest.
// Handshakes: net_in and net_out are credit links; net_stall (tile link multiplexer) holds the
// output register; AXI4 on axi (W only after its AW, no read ever issued, B in AW order).
module bsn_inv_ni
  import bsn_pkg::*;
  import bsn_tgt_pkg::*;
#(
    parameter int unsigned MESH_X      = 4,
    parameter int unsigned FLIT_W      = 128,  // also the AXI data width
    parameter int unsigned VC_DEPTH    = 4,
    parameter int unsigned OUTSTANDING = 4     // writes issued and not yet answered by B
) (
    // Clock and synchronous reset (noc_clk)
    input  logic          clk,
    input  logic          rst,
    // This node's coordinates: straps, constant, inside the mesh
    input  coord_t        node_x,
    input  coord_t        node_y,
    // Applied node-bypass fault configuration (noc_clk register, static while traffic flows)
    input  byp_cfg_t      fault_cfg,
    // Request flits from the local link (this NI returns the credits)
           bsn_link_if.rx net_in,
    // Response flits into the local link, and the link's stall of the output register
           bsn_link_if.tx net_out,
    input  logic          net_stall,
    // AXI4 manager port, write channels only: ADDR_W = bsn_pkg::ADDR_W, DATA_W = FLIT_W, ID_W = 1
           bsn_axi_if.mgr axi,
    // Error protection (noc_clk): data parity check enable, W data parity error pulse
    input  logic          dpar_en,
    output logic          dpar_err,
    // Header protection (noc_clk): check enable, header error event and its VC
    input  logic          hpar_en,
    output logic          hdr_err,
    output vc_t           hdr_err_vc,
    // Fabric drain: no request, write data or response at the ports (registered)
    output logic          idle,
    // Sleep handshake of the local router's input link L (this NI transmits; bsn_pm_if signals)
    input  logic          pm_sleep_req,
    output logic          pm_sleep_ack,
    output logic          pm_wake
);

  localparam int unsigned ParN = bsn_ras_pkg::grans(FLIT_W);
  // Write data buffer: the beats of OUTSTANDING packets of the largest invalidation (VC_DEPTH - 1
  // beats), a power of two, at least two.
  localparam int unsigned MaxBeats = (VC_DEPTH > 2) ? VC_DEPTH - 1 : 1;
  localparam int unsigned WdbBeats = 1 << $clog2(
      (OUTSTANDING * MaxBeats > 2) ? OUTSTANDING * MaxBeats : 2
  );
  localparam int unsigned AwQDepth = 2;
  localparam int unsigned IdW = 1;

  if (FLIT_W != 64 && FLIT_W != 128) begin : g_bad_flit_w
    $error("bsn_inv_ni: FLIT_W must be 64 or 128");
  end
  if (VC_DEPTH < 2) begin : g_bad_vc_depth
    $error("bsn_inv_ni: VC_DEPTH must be at least 2");
  end
  if (OUTSTANDING < 2) begin : g_bad_outstanding
    $error("bsn_inv_ni: OUTSTANDING must be at least 2");
  end
  if (axi.ID_W != IdW || axi.DATA_W != FLIT_W) begin : g_bad_axi
    $error("bsn_inv_ni: the AXI port has ID_W 1 and DATA_W FLIT_W");
  end

  // Node-bypass fault configuration, registered here so that the input port is on no path. It
  // changes only while the fabric is quiesced and drained: the routers use a new map from the
  // cycle after it is applied, this copy from the cycle after that, and the first request taken
  // after the quiesce reaches this NI several cycles later still (unit document), so no
  // response is routed under an old copy.
  byp_cfg_t fault_cfg_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_cfg_q <= '0;
    end else begin
      fault_cfg_q <= fault_cfg;
    end
  end

  // AW of one accepted write.
  typedef struct packed {
    addr_t                  addr;
    logic [PKT_LEN_W-1:0]   len;
    logic [2:0]             size;
    logic [QOS_LEVEL_W-1:0] qos;
  } inv_aw_t;

  // Acceptance and resources
  logic                     trk_full;
  logic                     awq_full;
  logic     [WDB_CNT_W-1:0] wdb_free;
  logic                     acc_valid;
  logic                     acc_hi;
  logic                     unused_acc_write;
  // A head on a response VC never reaches this NI: the tile link multiplexer passes it the request
  // network's VCs only, so the ejection's second HDR_TGT source stays idle here.
  logic                     unused_rsp_err;
  vc_t                      unused_rsp_err_vc;
  req_hdr_t                 acc_hdr;
  // W beats
  logic                     beat_valid;
  logic                     beat_hi;
  logic                     beat_last;
  logic     [   FLIT_W-1:0] beat_data;
  logic     [ FLIT_W/8-1:0] beat_strb;
  logic     [   2*ParN-1:0] beat_prot;
  logic     [   2*ParN-1:0] w_prot;

  // ---------------------------------------------------------------------------------------------
  // Ejection: whole packets, at the packet boundary only when everything they need is free
  // ---------------------------------------------------------------------------------------------
  bsn_tgt_eject #(
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH),
      .INV_PORT(1'b1),
      .MESH_X  (MESH_X)
  ) u_eject (
      .clk        (clk),
      .rst        (rst),
      .node_x     (node_x),
      .node_y     (node_y),
      .hpar_en    (hpar_en),
      .hdr_err    (hdr_err),
      .hdr_err_vc (hdr_err_vc),
      .rsp_err    (unused_rsp_err),
      .rsp_err_vc (unused_rsp_err_vc),
      .net_in     (net_in),
      .hi_entry_ok(!trk_full),
      .lo_entry_ok(!trk_full),
      .ar_ready   (1'b0),
      .aw_ready   (!awq_full),
      .wdb_free   (wdb_free),
      .acc_valid  (acc_valid),
      .acc_hi     (acc_hi),
      .acc_write  (unused_acc_write),
      .acc_hdr    (acc_hdr),
      .beat_valid (beat_valid),
      .beat_hi    (beat_hi),
      .beat_last  (beat_last),
      .beat_data  (beat_data),
      .beat_strb  (beat_strb),
      .beat_prot  (beat_prot)
  );

  // ---------------------------------------------------------------------------------------------
  // Tracker: response fields of every accepted write in acceptance order (= AW order = B order,
  // one AWID); an entry is held from acceptance to its B.
  // ---------------------------------------------------------------------------------------------
  rsp_info_t                             acc_info;
  rsp_info_t                             b_info;
  logic                                  trk_empty;
  logic                                  b_take;
  logic                                  b_hit;
  logic      [$clog2(OUTSTANDING+1)-1:0] unused_trk_count;

  always_comb begin
    acc_info = '0;
    acc_info.src_x = acc_hdr.rt.src_x;
    acc_info.src_y = acc_hdr.rt.src_y;
    acc_info.route = bsn_byp_pkg::first_hop_route(node_x, node_y, acc_hdr.rt.src_x,
                                                  acc_hdr.rt.src_y, fault_cfg_q);
    acc_info.tag = acc_hdr.txn.tag;
    acc_info.gen = acc_hdr.txn.gen;
    acc_info.stream = acc_hdr.txn.stream;
    acc_info.qos = acc_hdr.rt.qos;
    acc_info.exok = 1'b0;
  end

  bsn_fifo #(
      .WIDTH($bits(rsp_info_t)),
      .DEPTH(OUTSTANDING)
  ) u_trk (
      .clk      (clk),
      .rst      (rst),
      .push     (acc_valid),
      .push_data(acc_info),
      .full     (trk_full),
      .pop      (b_take),
      .pop_data (b_info),
      .empty    (trk_empty),
      .count    (unused_trk_count)
  );

  assign b_hit = !trk_empty;

  // ---------------------------------------------------------------------------------------------
  // AW queue and AW channel
  // ---------------------------------------------------------------------------------------------
  inv_aw_t                          acc_aw;
  inv_aw_t                          aw_head;
  logic                             awq_empty;
  logic    [$clog2(AwQDepth+1)-1:0] unused_awq_count;

  assign acc_aw.addr = acc_hdr.addr;
  assign acc_aw.len  = acc_hdr.len;
  assign acc_aw.size = acc_hdr.size;
  assign acc_aw.qos  = acc_hdr.rt.qos;

  bsn_fifo #(
      .WIDTH($bits(inv_aw_t)),
      .DEPTH(AwQDepth)
  ) u_awq (
      .clk      (clk),
      .rst      (rst),
      .push     (acc_valid),
      .push_data(acc_aw),
      .full     (awq_full),
      .pop      (axi.awvalid && axi.awready),
      .pop_data (aw_head),
      .empty    (awq_empty),
      .count    (unused_awq_count)
  );

  assign axi.awid    = '0;
  assign axi.awaddr  = aw_head.addr;
  assign axi.awlen   = 8'(aw_head.len);
  assign axi.awsize  = aw_head.size;
  assign axi.awburst = BURST_INCR;
  assign axi.awlock  = 1'b0;
  assign axi.awcache = '0;
  assign axi.awprot  = '0;
  assign axi.awqos   = {aw_head.qos, 2'b00};
  assign axi.awatop  = '0;
  assign axi.awvalid = !awq_empty;

  // ---------------------------------------------------------------------------------------------
  // Write data buffer and W channel, with the data parity check of the target NI
  // ---------------------------------------------------------------------------------------------
  bsn_tgt_wdb #(
      .FLIT_W(FLIT_W),
      .BEATS (WdbBeats)
  ) u_wdb (
      .clk       (clk),
      .rst       (rst),
      .rsv_valid (acc_valid),
      .rsv_hi    (acc_hi),
      .rsv_len   (acc_hdr.len),
      .free      (wdb_free),
      .beat_valid(beat_valid),
      .beat_hi   (beat_hi),
      .beat_last (beat_last),
      .beat_data (beat_data),
      .beat_strb (beat_strb),
      .beat_prot (beat_prot),
      .aw_done   (axi.awvalid && axi.awready),
      .wdata     (axi.wdata),
      .wstrb     (axi.wstrb),
      .wprot     (w_prot),
      .wlast     (axi.wlast),
      .wvalid    (axi.wvalid),
      .wready    (axi.wready)
  );

  bsn_par_check #(
      .DATA_W(FLIT_W)
  ) u_w_check (
      .clk       (clk),
      .rst       (rst),
      .en        (dpar_en),
      .data      (axi.wdata),
      .dpar      (w_prot[ParN-1:0]),
      .poison_in (w_prot[2*ParN-1:ParN]),
      .beat_fire (axi.wvalid && axi.wready),
      .poison_out(axi.wpoison),
      .err       (dpar_err)
  );

  // ---------------------------------------------------------------------------------------------
  // B to the response network (the target NI's response path; no read data here)
  // ---------------------------------------------------------------------------------------------
  logic           net_hold;
  logic           flit_ready;
  logic           idle_q;
  logic [IdW-1:0] unused_b_id;
  logic           unused_r_idx;
  logic           unused_r_take;
  logic           unused_r_last;
  logic           unused_inj_done;

  bsn_tgt_rsp #(
      .FLIT_W     (FLIT_W),
      .VC_DEPTH   (VC_DEPTH),
      .TGT_ID_W   (IdW),
      .TRK_ENTRIES(2)
  ) u_rsp (
      .clk       (clk),
      .rst       (rst),
      .node_x    (node_x),
      .node_y    (node_y),
      .one_lane  (fault_cfg_q.on),
      .rid       ('0),
      .rdata     ('0),
      .rresp     ('0),
      .rlast     (1'b0),
      .rpoison   ('0),
      .rvalid    (1'b0),
      .rready    (axi.rready),
      .bid       (axi.bid),
      .bresp     (axi.bresp),
      .bvalid    (axi.bvalid),
      .bready    (axi.bready),
      .r_idx     (unused_r_idx),
      .r_info    ('0),
      .r_beats   ('0),
      .r_take    (unused_r_take),
      .r_last    (unused_r_last),
      .b_id      (unused_b_id),
      .b_hit     (b_hit),
      .b_info    (b_info),
      .b_take    (b_take),
      .net_out   (net_out),
      .net_hold  (net_hold),
      .flit_ready(flit_ready),
      .net_stall (net_stall),
      .inj_arm   (1'b0),
      .inj_kind  ('0),
      .inj_gran  (1'b0),
      .inj_done  (unused_inj_done)
  );

  // Read channels: never a read.
  assign axi.arid    = '0;
  assign axi.araddr  = '0;
  assign axi.arlen   = '0;
  assign axi.arsize  = '0;
  assign axi.arburst = '0;
  assign axi.arlock  = 1'b0;
  assign axi.arcache = '0;
  assign axi.arprot  = '0;
  assign axi.arqos   = '0;
  assign axi.arvalid = 1'b0;

  logic unused_axi;
  assign unused_axi = ^{axi.arready, axi.rid, axi.rdata, axi.rresp, axi.rpoison, axi.rlast,
                        axi.rvalid, unused_acc_write, unused_b_id, unused_r_idx, unused_r_take,
                        unused_r_last, unused_inj_done, unused_trk_count, unused_awq_count,
                        acc_hdr};

  // ---------------------------------------------------------------------------------------------
  // Sleep handshake with the local router, and the drain status
  // ---------------------------------------------------------------------------------------------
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

  // As at a target NI: every invalidation starts at an initiator NI and ends there with its last
  // B, so with every initiator NI idle only what is visible at the ports remains.
  always_ff @(posedge clk) begin
    if (rst) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !axi.awvalid && !axi.wvalid && !flit_ready && !net_out.valid && !net_in.valid &&
                !net_in.crd_valid;
    end
  end

  assign idle = idle_q;

endmodule
