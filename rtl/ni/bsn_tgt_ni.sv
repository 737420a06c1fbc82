// bsn_tgt_ni: target network interface (request network to AXI4 manager port, AXI responses to
// the response network), on noc_clk at the flit width.
// Function: bsn_tgt_eject takes request packets from the two request VCs (high class first, with
// a starvation guard) and accepts a packet only when its tracker entry, its AR/AW skid room and,
// for a write, its write-data space are free; bsn_tgt_trk holds the request tracker (ARID =
// entry index, AWID = {source node, stream}, entries reserved for the high class, low-class cap)
// and issues AR and AW, with the exclusive table and stage (bsn_tgt_excl: pass-through or
// monitor exclusives, EXCL_MON); bsn_tgt_wdb stores W beats and issues them after their AW;
// bsn_tgt_excl_io translates exclusive slot IDs, maps EXOKAY, drains dropped writes and adds
// their local B; bsn_tgt_rsp packetizes R (a new packet where the RID changes) and B.
// Latency: request head flit on net_in to ARVALID/AWVALID 2 cycles (64-bit flits: from the
// second header flit); first R beat handshake to the response head flit on net_out 2 cycles.
// Handshakes: net_in and net_out are credit links (no ready); the AXI port follows AXI4 (W of a
// write only after its AW handshake, no W interleaving). The response path never waits on the
// request network. The node's coordinates are strap inputs, constant per instance, so that every
// target NI of one configuration is one module. AXI5 atomics: with AMO_UNIT the atomic unit
// bsn_tgt_amo sits between these parts (the internal AXI bus) and the port and executes them;
// else they pass with AWATOP. Protection: W beats are checked as they leave the write data buffer
// (bsn_par_check: WPOISON from the carried poison and any mismatch); bsn_tgt_rsp generates R
// parity and header protection and injects errors; bsn_tgt_eject sinks packets of bad header.
module bsn_tgt_ni
  import bsn_pkg::*;
  import bsn_tgt_pkg::*;
#(
    parameter int unsigned MESH_X       = 4,
    parameter int unsigned MESH_Y       = 4,
    parameter int unsigned FLIT_W       = 128,   // also the AXI data width
    parameter int unsigned VC_DEPTH     = 4,
    parameter int unsigned TGT_ID_W     = 8,
    parameter int unsigned TRK_ENTRIES  = 32,
    parameter int unsigned HI_RESERVED  = 4,
    parameter bit          EXCL_MON     = 1'b0,  // 1: the NI's own exclusive monitor decides
    parameter int unsigned EXCL_ENTRIES = 8,     // exclusive table entries
    parameter bit          AMO_UNIT     = 1'b0,  // 1: execute AXI5 atomics in bsn_tgt_amo
    parameter int unsigned AMO_SLOTS    = 4      // atomics in flight in the unit
) (
    // Clock and synchronous reset (noc_clk)
    input  logic                clk,
    input  logic                rst,
    // This node's coordinates: straps, constant, inside the mesh
    input  coord_t              node_x,
    input  coord_t              node_y,
    // Applied node-bypass fault configuration (noc_clk register, static while traffic flows)
    input  byp_cfg_t            fault_cfg = '0,
    // Request flits from the local router (this NI returns the credits)
           bsn_link_if.rx       net_in,
    // Response flits into the local router
           bsn_link_if.tx       net_out,
    // AXI4 manager port: ADDR_W = bsn_pkg::ADDR_W, DATA_W = FLIT_W, ID_W = TGT_ID_W
           bsn_axi_if.mgr       axi,
    // Low-class outstanding cap from the register block (noc_clk); 0 = no cap
    input  logic          [7:0] lo_cap,
    // Error protection (noc_clk): data parity check enable, W data parity error pulse
    input  logic                dpar_en,
    output logic                dpar_err,
    // Header protection (noc_clk): check enable, header error events (HDR_TGT pulses) with their
    // VCs: a request header that fails the check, and a head on a response VC
    input  logic                hpar_en = 1'b1,
    output logic                hdr_err,
    output vc_t                 hdr_err_vc,
    output logic                rsp_err,
    output vc_t                 rsp_err_vc,
    // Error injection (noc_clk): arm pulse for this NI, kind, granule; done pulse
    input  logic                inj_arm = 1'b0,
    input  logic          [1:0] inj_kind = '0,
    input  logic                inj_gran = 1'b0,
    output logic                inj_done,
    // Fabric drain: no request, write data or response at the ports (registered)
    output logic                idle,
    // Sleep handshake of the local router's input link L (this NI transmits; bsn_pm_if signals)
    input  logic                pm_sleep_req = 1'b0,
    output logic                pm_sleep_ack,
    output logic                pm_wake
);

  localparam int unsigned IdxW = $clog2(TRK_ENTRIES);
  localparam int unsigned ParN = bsn_ras_pkg::grans(FLIT_W);

  if (FLIT_W != 64 && FLIT_W != 128) begin : g_bad_flit_w
    $error("bsn_tgt_ni: FLIT_W must be 64 or 128");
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

  // Acceptance and resources
  logic                       hi_entry_ok;
  logic                       lo_entry_ok;
  logic                       ar_ready;
  logic                       aw_ready;
  logic      [ WDB_CNT_W-1:0] wdb_free;
  logic                       acc_valid;
  logic                       acc_hi;
  logic                       acc_write;
  req_hdr_t                   acc_hdr;
  // W beats
  logic                       beat_valid;
  logic                       beat_hi;
  logic                       beat_last;
  logic      [    FLIT_W-1:0] beat_data;
  logic      [  FLIT_W/8-1:0] beat_strb;
  logic      [    2*ParN-1:0] beat_prot;
  logic      [    2*ParN-1:0] w_prot;
  // Tracker lookups
  logic      [      IdxW-1:0] r_idx;
  rsp_info_t                  r_info;
  logic      [BEAT_OFS_W-1:0] r_beats;
  logic                       r_take;
  logic                       r_last;
  logic      [  TGT_ID_W-1:0] b_id;
  logic                       b_hit;
  rsp_info_t                  b_info;
  logic                       b_take;
  // Exclusive accesses
  logic      [      IdxW-1:0] slot_idx    [EXCL_ENTRIES];
  logic                       drop_valid;
  logic      [      IdxW-1:0] drop_idx;
  logic                       drop_go;
  logic                       wdb_aw_done;
  logic                       wdb_wvalid;
  logic                       wdb_wready;
  logic      [  TGT_ID_W-1:0] rsp_rid;
  logic      [           1:0] rsp_rresp;
  logic      [  TGT_ID_W-1:0] rsp_bid;
  logic      [           1:0] rsp_bresp;
  logic                       rsp_bvalid;
  logic                       rsp_bready;

  // Internal AXI bus (tracker, write data buffer, response path) and the AW's tracker entry
  logic      [      IdxW-1:0] aw_idx;

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (TGT_ID_W)
  ) int_axi ();

  bsn_tgt_eject #(
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH)
  ) u_eject (
      .clk        (clk),
      .rst        (rst),
      .node_x     (node_x),
      .node_y     (node_y),
      .hpar_en    (hpar_en),
      .hdr_err    (hdr_err),
      .hdr_err_vc (hdr_err_vc),
      .rsp_err    (rsp_err),
      .rsp_err_vc (rsp_err_vc),
      .net_in     (net_in),
      .hi_entry_ok(hi_entry_ok),
      .lo_entry_ok(lo_entry_ok),
      .ar_ready   (ar_ready),
      .aw_ready   (aw_ready),
      .wdb_free   (wdb_free),
      .acc_valid  (acc_valid),
      .acc_hi     (acc_hi),
      .acc_write  (acc_write),
      .acc_hdr    (acc_hdr),
      .beat_valid (beat_valid),
      .beat_hi    (beat_hi),
      .beat_last  (beat_last),
      .beat_data  (beat_data),
      .beat_strb  (beat_strb),
      .beat_prot  (beat_prot)
  );

  bsn_tgt_trk #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .TGT_ID_W    (TGT_ID_W),
      .TRK_ENTRIES (TRK_ENTRIES),
      .HI_RESERVED (HI_RESERVED),
      .EXCL_MON    (EXCL_MON),
      .EXCL_ENTRIES(EXCL_ENTRIES),
      .AMO_UNIT    (AMO_UNIT)
  ) u_trk (
      .clk        (clk),
      .rst        (rst),
      .node_x     (node_x),
      .node_y     (node_y),
      .fault_cfg  (fault_cfg_q),
      .lo_cap     (lo_cap),
      .hi_entry_ok(hi_entry_ok),
      .lo_entry_ok(lo_entry_ok),
      .ar_ready   (ar_ready),
      .aw_ready   (aw_ready),
      .acc_valid  (acc_valid),
      .acc_hi     (acc_hi),
      .acc_write  (acc_write),
      .acc_hdr    (acc_hdr),
      .r_idx      (r_idx),
      .r_info     (r_info),
      .r_beats    (r_beats),
      .r_take     (r_take),
      .r_last     (r_last),
      .b_id       (b_id),
      .b_hit      (b_hit),
      .b_info     (b_info),
      .b_take     (b_take),
      .arid       (int_axi.arid),
      .araddr     (int_axi.araddr),
      .arlen      (int_axi.arlen),
      .arsize     (int_axi.arsize),
      .arburst    (int_axi.arburst),
      .arlock     (int_axi.arlock),
      .arcache    (int_axi.arcache),
      .arprot     (int_axi.arprot),
      .arqos      (int_axi.arqos),
      .arvalid    (int_axi.arvalid),
      .arready    (int_axi.arready),
      .awid       (int_axi.awid),
      .awaddr     (int_axi.awaddr),
      .awlen      (int_axi.awlen),
      .awsize     (int_axi.awsize),
      .awburst    (int_axi.awburst),
      .awlock     (int_axi.awlock),
      .awcache    (int_axi.awcache),
      .awprot     (int_axi.awprot),
      .awqos      (int_axi.awqos),
      .awatop     (int_axi.awatop),
      .aw_idx     (aw_idx),
      .awvalid    (int_axi.awvalid),
      .awready    (int_axi.awready),
      .drop_valid (drop_valid),
      .drop_idx   (drop_idx),
      .drop_go    (drop_go),
      .slot_idx   (slot_idx)
  );

  bsn_tgt_excl_io #(
      .EXCL_MON    (EXCL_MON),
      .EXCL_ENTRIES(EXCL_ENTRIES),
      .TRK_ENTRIES (TRK_ENTRIES),
      .TGT_ID_W    (TGT_ID_W)
  ) u_excl_io (
      .clk        (clk),
      .rst        (rst),
      .slot_idx   (slot_idx),
      .axi_rid    (int_axi.rid),
      .axi_rresp  (int_axi.rresp),
      .rsp_rid    (rsp_rid),
      .rsp_rresp  (rsp_rresp),
      .axi_bid    (int_axi.bid),
      .axi_bresp  (int_axi.bresp),
      .axi_bvalid (int_axi.bvalid),
      .axi_bready (int_axi.bready),
      .rsp_bid    (rsp_bid),
      .rsp_bresp  (rsp_bresp),
      .rsp_bvalid (rsp_bvalid),
      .rsp_bready (rsp_bready),
      .drop_valid (drop_valid),
      .drop_idx   (drop_idx),
      .drop_go    (drop_go),
      .aw_hs      (int_axi.awvalid && int_axi.awready),
      .wdb_aw_done(wdb_aw_done),
      .wdb_wvalid (wdb_wvalid),
      .wdb_wlast  (int_axi.wlast),
      .wdb_wready (wdb_wready),
      .axi_wvalid (int_axi.wvalid),
      .axi_wready (int_axi.wready)
  );

  bsn_tgt_wdb #(
      .FLIT_W(FLIT_W)
  ) u_wdb (
      .clk       (clk),
      .rst       (rst),
      .rsv_valid (acc_valid && acc_write),
      .rsv_hi    (acc_hi),
      .rsv_len   (acc_hdr.len),
      .free      (wdb_free),
      .beat_valid(beat_valid),
      .beat_hi   (beat_hi),
      .beat_last (beat_last),
      .beat_data (beat_data),
      .beat_strb (beat_strb),
      .beat_prot (beat_prot),
      .aw_done   (wdb_aw_done),
      .wdata     (int_axi.wdata),
      .wstrb     (int_axi.wstrb),
      .wprot     (w_prot),
      .wlast     (int_axi.wlast),
      .wvalid    (wdb_wvalid),
      .wready    (wdb_wready)
  );

  // Sleep handshake: credit mask and a response flit ready (see below)
  logic net_hold;
  logic flit_ready;
  logic idle_q;

  bsn_tgt_rsp #(
      .FLIT_W     (FLIT_W),
      .VC_DEPTH   (VC_DEPTH),
      .TGT_ID_W   (TGT_ID_W),
      .TRK_ENTRIES(TRK_ENTRIES)
  ) u_rsp (
      .clk       (clk),
      .rst       (rst),
      .node_x    (node_x),
      .node_y    (node_y),
      .one_lane  (fault_cfg_q.on),
      .rid       (rsp_rid),
      .rdata     (int_axi.rdata),
      .rresp     (rsp_rresp),
      .rlast     (int_axi.rlast),
      .rpoison   (int_axi.rpoison),
      .rvalid    (int_axi.rvalid),
      .rready    (int_axi.rready),
      .bid       (rsp_bid),
      .bresp     (rsp_bresp),
      .bvalid    (rsp_bvalid),
      .bready    (rsp_bready),
      .r_idx     (r_idx),
      .r_info    (r_info),
      .r_beats   (r_beats),
      .r_take    (r_take),
      .r_last    (r_last),
      .b_id      (b_id),
      .b_hit     (b_hit),
      .b_info    (b_info),
      .b_take    (b_take),
      .net_out   (net_out),
      .net_hold  (net_hold),
      .flit_ready(flit_ready),
      .inj_arm   (inj_arm),
      .inj_kind  (inj_kind),
      .inj_gran  (inj_gran),
      .inj_done  (inj_done)
  );

  // W data parity check as the beat leaves the write data buffer: WPOISON from the carried poison
  // and the mismatch.
  bsn_par_check #(
      .DATA_W(FLIT_W)
  ) u_w_check (
      .clk       (clk),
      .rst       (rst),
      .en        (dpar_en),
      .data      (int_axi.wdata),
      .dpar      (w_prot[ParN-1:0]),
      .poison_in (w_prot[2*ParN-1:ParN]),
      .beat_fire (int_axi.wvalid && int_axi.wready),
      .poison_out(int_axi.wpoison),
      .err       (dpar_err)
  );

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

  // Every transaction starts at an initiator NI and ends there with its last response, so with
  // every initiator NI idle the target NI has nothing left but what is visible at its ports.
  always_ff @(posedge clk) begin
    if (rst) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !axi.arvalid && !axi.awvalid && !axi.wvalid && !flit_ready &&
                !net_out.valid && !net_in.valid && !net_in.crd_valid;
    end
  end

  assign idle = idle_q;

  // ---------------------------------------------------------------------------------------------
  // Atomics: executed by the atomic unit, or passed to the subordinate with AWATOP
  // ---------------------------------------------------------------------------------------------
  if (AMO_UNIT) begin : g_amo_unit
    bsn_tgt_amo #(
        .DATA_W     (FLIT_W),
        .TGT_ID_W   (TGT_ID_W),
        .TRK_ENTRIES(TRK_ENTRIES),
        .SLOTS      (AMO_SLOTS)
    ) u_amo (
        .clk       (clk),
        .rst       (rst),
        .int_axi   (int_axi),
        .int_aw_idx(aw_idx),
        .ext_axi   (axi)
    );
  end else begin : g_amo_pass
    logic [IdxW-1:0] unused_aw_idx;
    assign unused_aw_idx   = aw_idx;
    assign axi.awid        = int_axi.awid;
    assign axi.awaddr      = int_axi.awaddr;
    assign axi.awlen       = int_axi.awlen;
    assign axi.awsize      = int_axi.awsize;
    assign axi.awburst     = int_axi.awburst;
    assign axi.awlock      = int_axi.awlock;
    assign axi.awcache     = int_axi.awcache;
    assign axi.awprot      = int_axi.awprot;
    assign axi.awqos       = int_axi.awqos;
    assign axi.awatop      = int_axi.awatop;
    assign axi.awvalid     = int_axi.awvalid;
    assign int_axi.awready = axi.awready;
    assign axi.wdata       = int_axi.wdata;
    assign axi.wstrb       = int_axi.wstrb;
    assign axi.wpoison     = int_axi.wpoison;
    assign axi.wlast       = int_axi.wlast;
    assign axi.wvalid      = int_axi.wvalid;
    assign int_axi.wready  = axi.wready;
    assign int_axi.bid     = axi.bid;
    assign int_axi.bresp   = axi.bresp;
    assign int_axi.bvalid  = axi.bvalid;
    assign axi.bready      = int_axi.bready;
    assign axi.arid        = int_axi.arid;
    assign axi.araddr      = int_axi.araddr;
    assign axi.arlen       = int_axi.arlen;
    assign axi.arsize      = int_axi.arsize;
    assign axi.arburst     = int_axi.arburst;
    assign axi.arlock      = int_axi.arlock;
    assign axi.arcache     = int_axi.arcache;
    assign axi.arprot      = int_axi.arprot;
    assign axi.arqos       = int_axi.arqos;
    assign axi.arvalid     = int_axi.arvalid;
    assign int_axi.arready = axi.arready;
    assign int_axi.rid     = axi.rid;
    assign int_axi.rdata   = axi.rdata;
    assign int_axi.rresp   = axi.rresp;
    assign int_axi.rpoison = axi.rpoison;
    assign int_axi.rlast   = axi.rlast;
    assign int_axi.rvalid  = axi.rvalid;
    assign axi.rready      = int_axi.rready;
  end

endmodule
