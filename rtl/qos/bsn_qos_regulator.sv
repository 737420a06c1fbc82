// bsn_qos_regulator: per-initiator QoS regulator between the initiator's AXI4 port (up) and
// the width and clock adapter (dn), in the agent domain.
// Function: per direction (read: AR/R, write: AW/W/B) a token bucket and an outstanding limit
// decide admission of each address request; AxQOS is replaced by the urgency level (request
// held past the bound) or the override; byte and stall counters with saturation flags. The
// setting set arrives from apb_clk with a commit and is applied at a quiet point; status
// snapshots return to apb_clk. W, B and R pass unchanged, combinationally.
// Latency: AR and AW pass combinationally (no added cycle) whenever the admission terms hold;
// the token compare takes the request's AxLEN and AxSIZE in its own cycle, so an address
// channel passes one request per cycle while the tokens cover each. The all-zero (reset) set
// admits every request.
// Handshakes: AXI4 valid/ready on up and dn; on dn a raised AxVALID stays high with a stable
// payload until AxREADY. The cfg port follows bsn_qos_cfg_if (apb_clk).
// Structure: bsn_qos_gate (x2, AR and AW), bsn_qos_bucket (x2, with bsn_qos_tok_cmp),
// bsn_qos_outst (x2), bsn_qos_amo_ids, bsn_qos_urg (x2), bsn_qos_counters, bsn_qos_commit,
// bsn_qos_cdc.
module bsn_qos_regulator
  import bsn_qos_pkg::*;
#(
    parameter int unsigned DATA_W = 128,  // agent-side AXI data width (32, 64, 128)
    parameter int unsigned ID_W   = 8,
    parameter int unsigned ADDR_W = 40
) (
    input logic agent_clk,  // agent domain (agent_clk, or noc_clk on a synchronous port)
    input logic agent_rst,  // synchronous, active high
    bsn_axi_if.sub up,  // from the initiator (agent)
    bsn_axi_if.mgr dn,  // toward the width and clock adapter
    input logic apb_clk,
    input logic apb_rst,
    bsn_qos_cfg_if.reg_side cfg  // apb_clk domain
);

  if (DATA_W != 32 && DATA_W != 64 && DATA_W != 128) begin : g_bad_data_w
    $error("bsn_qos_regulator: DATA_W must be 32, 64 or 128");
  end
  if (ID_W < 1) begin : g_bad_id_w
    $error("bsn_qos_regulator: ID_W must be at least 1");
  end
  if (ADDR_W < 12 || ADDR_W > 64) begin : g_bad_addr_w
    $error("bsn_qos_regulator: ADDR_W must be 12 to 64");
  end

  if ((up.DATA_W != DATA_W) || (dn.DATA_W != DATA_W)) begin : g_bad_if_data_w
    $error("bsn_qos_regulator: interface data widths differ from DATA_W");
  end
  if ((up.ID_W != ID_W) || (dn.ID_W != ID_W)) begin : g_bad_if_id_w
    $error("bsn_qos_regulator: interface ID widths differ from ID_W");
  end
  if ((up.ADDR_W != ADDR_W) || (dn.ADDR_W != ADDR_W)) begin : g_bad_if_addr_w
    $error("bsn_qos_regulator: interface address widths differ from ADDR_W");
  end
  // The largest request, 256 beats of 128 bytes, must fit the byte count and the token range.
  if (QOS_REQ_BYTES_W < 16) begin : g_bad_req_bytes_w
    $error("bsn_qos_regulator: QOS_REQ_BYTES_W must hold 256 x 128 bytes");
  end

  localparam int unsigned TOK_W = QOS_DEPTH_W + 2 + QOS_RATE_FRAC_W;
  localparam int unsigned OUTST_CNT_W = QOS_OUTST_W + 2;
  localparam int unsigned WR_OPEN_W = QOS_OUTST_W + 2;

  // Commit state and the applied set.
  logic                               cmd_valid;
  logic                               cmd_commit;
  logic                               cmd_clear;
  qos_cfg_t                           cmd_cfg;
  logic                               pending;
  logic                               apply;
  qos_cfg_t                           act;
  logic         [    QOS_EPOCH_W-1:0] commit_epoch;
  logic signed  [      WR_OPEN_W-1:0] wr_open;
  qos_snap_t                          snap;

  // Per-direction state, indexed by QOS_DIR_RD / QOS_DIR_WR.
  logic         [                1:0] tok_full;
  logic         [                1:0] tok_ge_req;
  logic         [    QOS_AXLEN_W-1:0] req_len      [2];
  logic         [   QOS_AXSIZE_W-1:0] req_size     [2];
  logic         [                1:0] outst_ok;
  logic         [                1:0] escalated;
  logic         [                1:0] urg_event;
  logic         [                1:0] dn_hs;
  logic         [                1:0] held;
  logic         [                1:0] raised;
  logic         [                1:0] hs_q;
  logic         [QOS_REQ_BYTES_W-1:0] hs_bytes_q   [2];
  logic         [                1:0] resp_hs;
  logic                               rlast_up_hs;
  logic signed  [          TOK_W-1:0] tok_q        [2];
  logic         [    OUTST_CNT_W-1:0] outst_cnt    [2];
  qos_dir_cfg_t                       act_dir      [2];
  logic         [    QOS_DEPTH_W-1:0] pend_depth   [2];
  logic                               wlast_up_hs;

  assign act_dir[QOS_DIR_RD] = act.rd;
  assign act_dir[QOS_DIR_WR] = act.wr;

  // ---------------------------------------------------------------------------------------------
  // Address channels: admission gates; the payload passes with AxQOS rewritten
  // ---------------------------------------------------------------------------------------------
  bsn_qos_gate u_ar_gate (
      .clk       (agent_clk),
      .rst       (agent_rst),
      .up_valid  (up.arvalid),
      .up_ready  (up.arready),
      .up_len    (up.arlen),
      .up_size   (up.arsize),
      .up_qos    (up.arqos),
      .dn_valid  (dn.arvalid),
      .dn_ready  (dn.arready),
      .dn_qos    (dn.arqos),
      .tok_full  (tok_full[QOS_DIR_RD]),
      .tok_ge_req(tok_ge_req[QOS_DIR_RD]),
      .outst_ok  (outst_ok[QOS_DIR_RD]),
      .pending   (pending),
      .ovr_en    (act.rd.ovr_en),
      .ovr_qos   (act.rd.ovr_qos),
      .escalated (escalated[QOS_DIR_RD]),
      .urg_qos   (act.urg_qos),
      .dn_hs     (dn_hs[QOS_DIR_RD]),
      .held      (held[QOS_DIR_RD]),
      .raised    (raised[QOS_DIR_RD]),
      .hs_q      (hs_q[QOS_DIR_RD]),
      .hs_bytes_q(hs_bytes_q[QOS_DIR_RD])
  );

  bsn_qos_gate u_aw_gate (
      .clk       (agent_clk),
      .rst       (agent_rst),
      .up_valid  (up.awvalid),
      .up_ready  (up.awready),
      .up_len    (up.awlen),
      .up_size   (up.awsize),
      .up_qos    (up.awqos),
      .dn_valid  (dn.awvalid),
      .dn_ready  (dn.awready),
      .dn_qos    (dn.awqos),
      .tok_full  (tok_full[QOS_DIR_WR]),
      .tok_ge_req(tok_ge_req[QOS_DIR_WR]),
      .outst_ok  (outst_ok[QOS_DIR_WR]),
      .pending   (pending),
      .ovr_en    (act.wr.ovr_en),
      .ovr_qos   (act.wr.ovr_qos),
      .escalated (escalated[QOS_DIR_WR]),
      .urg_qos   (act.urg_qos),
      .dn_hs     (dn_hs[QOS_DIR_WR]),
      .held      (held[QOS_DIR_WR]),
      .raised    (raised[QOS_DIR_WR]),
      .hs_q      (hs_q[QOS_DIR_WR]),
      .hs_bytes_q(hs_bytes_q[QOS_DIR_WR])
  );

  // Read address payload (AxQOS from the gate)
  assign dn.arid              = up.arid;
  assign dn.araddr            = up.araddr;
  assign dn.arlen             = up.arlen;
  assign dn.arsize            = up.arsize;
  assign dn.arburst           = up.arburst;
  assign dn.arlock            = up.arlock;
  assign dn.arcache           = up.arcache;
  assign dn.arprot            = up.arprot;
  // Write address payload (AxQOS from the gate)
  assign dn.awid              = up.awid;
  assign dn.awaddr            = up.awaddr;
  assign dn.awlen             = up.awlen;
  assign dn.awsize            = up.awsize;
  assign dn.awburst           = up.awburst;
  assign dn.awlock            = up.awlock;
  assign dn.awcache           = up.awcache;
  assign dn.awprot            = up.awprot;
  assign dn.awatop            = up.awatop;
  // Write data, unchanged
  assign dn.wdata             = up.wdata;
  assign dn.wstrb             = up.wstrb;
  assign dn.wpoison           = up.wpoison;
  assign dn.wlast             = up.wlast;
  assign dn.wvalid            = up.wvalid;
  assign up.wready            = dn.wready;
  // Write response, unchanged
  assign up.bid               = dn.bid;
  assign up.bresp             = dn.bresp;
  assign up.bvalid            = dn.bvalid;
  assign dn.bready            = up.bready;
  // Read data, unchanged
  assign up.rid               = dn.rid;
  assign up.rdata             = dn.rdata;
  assign up.rresp             = dn.rresp;
  assign up.rpoison           = dn.rpoison;
  assign up.rlast             = dn.rlast;
  assign up.rvalid            = dn.rvalid;
  assign dn.rready            = up.rready;

  // Size fields of the request at up, for the token compares.
  assign req_len[QOS_DIR_RD]  = up.arlen;
  assign req_size[QOS_DIR_RD] = up.arsize;
  assign req_len[QOS_DIR_WR]  = up.awlen;
  assign req_size[QOS_DIR_WR] = up.awsize;

  // Transaction ends on up: the last R beat of a read (an atomic's R burst is told by its ID
  // and ends no read), the B handshake (a write or an atomic); the end of a W burst.
  assign rlast_up_hs          = up.rvalid && up.rready && up.rlast;
  assign resp_hs[QOS_DIR_WR]  = up.bvalid && up.bready;
  assign wlast_up_hs          = up.wvalid && up.wready && up.wlast;

  bsn_qos_amo_ids #(
      .ID_W(ID_W)
  ) u_amo_ids (
      .clk     (agent_clk),
      .rst     (agent_rst),
      .aw_hs   (dn_hs[QOS_DIR_WR]),
      .awid    (up.awid),
      .awatop  (up.awatop),
      .rlast_hs(rlast_up_hs),
      .rid     (up.rid),
      .rd_end  (resp_hs[QOS_DIR_RD])
  );

  // ---------------------------------------------------------------------------------------------
  // Per direction: token bucket, outstanding counter, urgency timer
  // ---------------------------------------------------------------------------------------------
  for (genvar d = 0; d < 2; d++) begin : g_dir
    bsn_qos_bucket #(
        .TOK_W(TOK_W)
    ) u_bucket (
        .clk        (agent_clk),
        .rst        (agent_rst),
        .bucket_en  (act_dir[d].bucket_en),
        .rate       (act_dir[d].rate),
        .depth      (act_dir[d].depth),
        .apply      (apply),
        .apply_depth(pend_depth[d]),
        .hs         (dn_hs[d]),
        .hs_q       (hs_q[d]),
        .hs_bytes_q (hs_bytes_q[d]),
        .req_len    (req_len[d]),
        .req_size   (req_size[d]),
        .tok_full   (tok_full[d]),
        .tok_ge_req (tok_ge_req[d]),
        .tok_q      (tok_q[d])
    );

    bsn_qos_outst #(
        .CNT_W(OUTST_CNT_W)
    ) u_outst (
        .clk      (agent_clk),
        .rst      (agent_rst),
        .inc      (dn_hs[d]),
        .dec      (resp_hs[d]),
        .max_outst(act_dir[d].max_outst),
        .outst_ok (outst_ok[d]),
        .cnt_q    (outst_cnt[d])
    );

    bsn_qos_urg u_urg (
        .clk        (agent_clk),
        .rst        (agent_rst),
        .held       (held[d]),
        .passed     (dn_hs[d]),
        .urg_bound  (act.urg_bound),
        .escalated  (escalated[d]),
        .event_pulse(urg_event[d])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Commit, quiet point and applied set
  // ---------------------------------------------------------------------------------------------
  bsn_qos_commit #(
      .WR_OPEN_W(WR_OPEN_W)
  ) u_commit (
      .clk          (agent_clk),
      .rst          (agent_rst),
      .commit_valid (cmd_commit),
      .commit_cfg   (cmd_cfg),
      .aw_dn_hs     (dn_hs[QOS_DIR_WR]),
      .wlast_up_hs  (wlast_up_hs),
      .ar_raised    (raised[QOS_DIR_RD]),
      .aw_raised    (raised[QOS_DIR_WR]),
      .pending      (pending),
      .apply        (apply),
      .act_cfg      (act),
      .pend_rd_depth(pend_depth[QOS_DIR_RD]),
      .pend_wr_depth(pend_depth[QOS_DIR_WR]),
      .commit_epoch (commit_epoch),
      .wr_open_q    (wr_open)
  );

  // ---------------------------------------------------------------------------------------------
  // Counters and the status snapshot
  // ---------------------------------------------------------------------------------------------
  bsn_qos_counters u_counters (
      .clk          (agent_clk),
      .rst          (agent_rst),
      .rd_hs_q      (hs_q[QOS_DIR_RD]),
      .rd_hs_bytes_q(hs_bytes_q[QOS_DIR_RD]),
      .wr_hs_q      (hs_q[QOS_DIR_WR]),
      .wr_hs_bytes_q(hs_bytes_q[QOS_DIR_WR]),
      .rd_held      (held[QOS_DIR_RD]),
      .wr_held      (held[QOS_DIR_WR]),
      .rd_urg_event (urg_event[QOS_DIR_RD]),
      .wr_urg_event (urg_event[QOS_DIR_WR]),
      .clear        (cmd_clear),
      .cnt          (snap.cnt),
      .sat          (snap.sat),
      .clear_epoch  (snap.clear_epoch),
      .urg_events   (snap.urg_events)
  );

  assign snap.commit_epoch = commit_epoch;

  // ---------------------------------------------------------------------------------------------
  // Clock-domain crossing to and from apb_clk
  // ---------------------------------------------------------------------------------------------
  bsn_qos_cdc u_cdc (
      .agent_clk (agent_clk),
      .agent_rst (agent_rst),
      .cmd_valid (cmd_valid),
      .cmd_commit(cmd_commit),
      .cmd_clear (cmd_clear),
      .cmd_cfg   (cmd_cfg),
      .snap      (snap),
      .apb_clk   (apb_clk),
      .apb_rst   (apb_rst),
      .cfg       (cfg)
  );

  // Observed by the bound checker only: the token and outstanding registers, the write-burst
  // count and the command strobe.
  logic unused_chk;
  assign unused_chk = ^{cmd_valid, tok_q[0], tok_q[1], outst_cnt[0], outst_cnt[1], wr_open};

endmodule
