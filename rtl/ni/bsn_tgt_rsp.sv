// bsn_tgt_rsp: response packetization of the target NI.
// Function: R and B enter through skid buffers. R: two lanes (bsn_tgt_rsp_lane), lane 0 on VC 2
// (escape), lane 1 on VC 3 (adaptive), each with at most one open read packet, so two packets are
// open at once. A beat goes to the open lane of its ARID, else opens an idle lane (the one whose
// VC is not last_vc, if idle) with its header (beat offset = beats of that read already taken,
// from the tracker). With both lanes open, a beat of a third ARID, or a B waiting while both VCs
// carry an open packet, closes the lane that opened first. B: looked up by BID in the tracker
// into a one-flit response register; it takes a VC with no open packet on the link (the one
// other than last_vc first). Output: stage 1 alternates between the lanes whatever their levels;
// stage 2 ranks the winner against B: a side passed HI_BURST times in a row goes, else the higher
// QoS level, else the side not sent last when both could go. Credits per VC, usable on arrival.
// Latency: R handshake in cycle t, header in the output register at the end of t+1, on net_out
// in t+2; each beat leaves one cycle after the next beat of its ARID arrives (or at once as the
// tail). B handshake in t, B response register in t+1, on net_out in t+2 at the earliest.
// Handshakes: RREADY and BREADY are the skid buffers' registered ready. A flit is sent only on
// a credit of its VC; at most one flit per cycle.
// Protection: the even parity of each 64-bit granule of an R beat is generated as the beat
// enters the R skid buffer and travels with it and its RPOISON to the link (zero on header and
// B flits); hpar and tpar of both headers are generated before the lanes and the B register.
// Node bypass: with one_lane (a fault map applied) lane 1 and VC 3 are unused.
module bsn_tgt_rsp
  import bsn_pkg::*;
  import bsn_tgt_pkg::*;
  import bsn_tgt_rsp_pkg::*;
#(
    parameter  int unsigned FLIT_W      = 128,
    parameter  int unsigned VC_DEPTH    = 4,
    parameter  int unsigned TGT_ID_W    = 8,
    parameter  int unsigned TRK_ENTRIES = 32,
    // Granules (64 bits) of a flit: one data parity and one poison bit each
    localparam int unsigned PAR_N       = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input  logic                                    clk,
    input  logic                                    rst,
    // This node's coordinates (straps, constant)
    input  coord_t                                  node_x,
    input  coord_t                                  node_y,
    // Node bypass: every response on VC 2 (static while traffic flows)
    input  logic                                    one_lane,
    // AXI R channel (manager side)
    input  logic          [           TGT_ID_W-1:0] rid,
    input  logic          [             FLIT_W-1:0] rdata,
    input  logic          [                    1:0] rresp,
    input  logic                                    rlast,
    input  logic          [              PAR_N-1:0] rpoison,
    input  logic                                    rvalid,
    output logic                                    rready,
    // AXI B channel (manager side)
    input  logic          [           TGT_ID_W-1:0] bid,
    input  logic          [                    1:0] bresp,
    input  logic                                    bvalid,
    output logic                                    bready,
    // Tracker R lookup (direct by ARID), beat taken, last beat taken
    output logic          [$clog2(TRK_ENTRIES)-1:0] r_idx,
    input  rsp_info_t                               r_info,
    input  logic          [         BEAT_OFS_W-1:0] r_beats,
    output logic                                    r_take,
    output logic                                    r_last,
    // Tracker B lookup (by AWID), B taken
    output logic          [           TGT_ID_W-1:0] b_id,
    input  logic                                    b_hit,
    input  rsp_info_t                               b_info,
    output logic                                    b_take,
    // Response link into the local router: flits out (from flops), credits in
           bsn_link_if.tx                           net_out,
    // Sleep handshake of the local router: credit mask (no flit sent while high) and a flit
    // ready to send
    input  logic                                    net_hold = 1'b0,
    output logic                                    flit_ready,
    // Link stall (tile link multiplexer): the output register keeps its flit, nothing is sent
    input  logic                                    net_stall = 1'b0,
    // Error injection (bsn_ni_inj): arm pulse for this NI, kind, granule; done pulse
    input  logic                                    inj_arm = 1'b0,
    input  logic          [                    1:0] inj_kind = '0,
    input  logic                                    inj_gran = 1'b0,
    output logic                                    inj_done
);

  localparam int unsigned SideW = FLIT_W / 8;
  localparam int unsigned IdxW = $clog2(TRK_ENTRIES);
  localparam int unsigned Lanes = 2;
  localparam int unsigned CrdW = $clog2(VC_DEPTH + 1);
  localparam int unsigned ProtW = 2 * PAR_N;
  localparam int unsigned MaxGrans = bsn_ras_pkg::MAX_GRANS;
  // Pass count of a stage-2 side: 0 to HI_BURST
  localparam int unsigned PassW = $clog2(HI_BURST + 1);

  typedef struct packed {
    logic [ProtW-1:0]    prot;  // {poison, dpar}
    logic [TGT_ID_W-1:0] id;
    logic [FLIT_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } r_beat_t;

  typedef struct packed {
    logic [TGT_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_beat_t;

  // VC of each lane: lane 0 on the escape VC, lane 1 on the adaptive VC.
  function automatic vc_t lane_vc(int unsigned l);
    return (l == 0) ? VC_RSP_ESCAPE : VC_RSP_ADAPTIVE;
  endfunction

  // R skid output and beat steering
  r_beat_t                      rs;
  logic                         rs_valid;
  logic                         rs_ready;
  logic       [      Lanes-1:0] lane_match;
  logic                         r_hit;
  logic                         new_pkt;
  logic                         open_ok;
  logic                         open_lane;
  logic       [      Lanes-1:0] lane_open;
  logic       [      Lanes-1:0] lane_push;
  logic       [      Lanes-1:0] lane_close;
  logic                         both_open;
  logic                         vc_needed;
  logic                         older_q;
  // Lane state and offered flits
  logic       [      Lanes-1:0] lane_idle;
  logic       [      Lanes-1:0] lane_is_open;
  logic       [   TGT_ID_W-1:0] lane_id         [Lanes];
  logic       [      Lanes-1:0] lane_full;
  logic       [      Lanes-1:0] lane_on_link;
  logic       [      Lanes-1:0] lane_can;
  logic       [QOS_LEVEL_W-1:0] lane_qos        [Lanes];
  flit_type_e                   lane_ftype      [Lanes];
  logic       [     FLIT_W-1:0] lane_data       [Lanes];
  logic       [            1:0] lane_resp       [Lanes];
  logic       [      ProtW-1:0] lane_prot       [Lanes];
  logic       [      Lanes-1:0] lane_gnt;
  // Stage 1: lane against lane
  logic                         r_sel;
  logic                         lane_rr_q;
  logic                         r_can;
  logic       [QOS_LEVEL_W-1:0] r_qos;
  // B skid output and B response register
  b_beat_t                      bs;
  logic                         bs_valid;
  logic                         bs_ready;
  logic                         b_reg_valid_q;
  logic                         b_reg_valid_d;
  logic       [     FLIT_W-1:0] b_reg_flit_q;
  logic                         b_load;
  vc_t                          b_vc;
  logic                         b_can;
  logic       [QOS_LEVEL_W-1:0] b_qos_q;
  // New-packet VC preference
  vc_t                          last_vc_q;
  logic                         pref_lane;
  logic       [      Lanes-1:0] b_free;
  // Stage 2: R against B
  logic                         both_can;
  logic                         b_higher;
  logic                         r_higher;
  logic       [      PassW-1:0] pass_r_q;
  logic       [      PassW-1:0] pass_r_d;
  logic       [      PassW-1:0] pass_b_q;
  logic       [      PassW-1:0] pass_b_d;
  logic                         pass_r_max;
  logic                         pass_b_max;
  logic                         sel_b;
  logic                         gnt_r;
  logic                         gnt_b;
  logic                         prio_b_q;
  logic                         prio_b_d;
  // Output register
  logic                         send;
  vc_t                          send_vc;
  flit_type_e                   send_ftype;
  logic       [     FLIT_W-1:0] send_data;
  logic       [      SideW-1:0] send_side;
  logic       [      ProtW-1:0] send_prot;
  logic                         out_valid_q;
  flit_type_e                   out_ftype_q;
  vc_t                          out_vc_q;
  logic       [     FLIT_W-1:0] out_data_q;
  logic       [      SideW-1:0] out_side_q;
  logic       [      ProtW-1:0] out_prot_q;
  // Even parity of each granule of the R beat from the subordinate
  logic       [   MaxGrans-1:0] r_par_all;
  logic       [      PAR_N-1:0] r_par;
  // Credits of the response VCs (index = lane)
  logic       [      Lanes-1:0] crd_ok;
  logic       [      Lanes-1:0] crd_raw;
  logic       [      Lanes-1:0] lane_has_flit;
  logic       [      Lanes-1:0] crd_inc;
  logic       [      Lanes-1:0] crd_dec;
  logic       [       CrdW-1:0] unused_crd_count[Lanes];
  rsp_hdr_t                     r_hdr;
  logic       [     FLIT_W-1:0] b_hdr_flit;
  rsp_hdr_t                     b_hdr;
  logic                         unused_rsp;

  // Response header: only rsp_hdr_t bits [63:0] are sent, zero-extended to the flit.
  // The source is this node (own_x, own_y: the coordinate straps).
  function automatic rsp_hdr_t rsp_hdr(pkt_type_e t, rsp_info_t info, logic [BEAT_OFS_W-1:0] ofs,
                                       axi_resp_e resp, coord_t own_x, coord_t own_y);
    rsp_hdr_t h;
    h             = '0;
    h.rt.pkt_type = t;
    h.rt.vnet     = VNET_RSP;
    h.rt.qos      = info.qos;
    h.rt.route    = info.route;
    h.rt.dst_x    = info.src_x;
    h.rt.dst_y    = info.src_y;
    h.rt.src_x    = own_x;
    h.rt.src_y    = own_y;
    h.txn.tag     = info.tag;
    h.txn.gen     = info.gen;
    h.txn.stream  = info.stream;
    h.beat_ofs    = ofs;
    // Exclusive hook: a write that the target NI's exclusive monitor passed answers EXOKAY.
    h.resp        = excl_bresp(resp, info.exok);
    return h;
  endfunction

  // Both headers leave with hpar and tpar generated (the tpar of the sent half only).
  assign r_hdr = bsn_ras_pkg::hdr_protect(
      rsp_hdr(PKT_RD_RSP, r_info, r_beats, RESP_OKAY, node_x, node_y), 1'b1
  );
  assign b_hdr = bsn_ras_pkg::hdr_protect(
      rsp_hdr(PKT_WR_RSP, b_info, '0, axi_resp_e'(bs.resp), node_x, node_y), 1'b1
  );

  always_comb begin
    b_hdr_flit                     = '0;
    b_hdr_flit[RSP_HDR_USED_W-1:0] = b_hdr[RSP_HDR_USED_W-1:0];
  end

  // ---------------------------------------------------------------------------------------------
  // Input skid buffers
  // ---------------------------------------------------------------------------------------------
  assign r_par_all = bsn_ras_pkg::gran_parity(bsn_ras_pkg::MAX_DATA_W'(rdata));
  assign r_par     = r_par_all[PAR_N-1:0];

  bsn_skid_buf #(
      .WIDTH($bits(r_beat_t))
  ) u_r_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (rvalid),
      .in_ready (rready),
      .in_data  ({rpoison, r_par, rid, rdata, rresp, rlast}),
      .out_valid(rs_valid),
      .out_ready(rs_ready),
      .out_data (rs)
  );

  bsn_skid_buf #(
      .WIDTH($bits(b_beat_t))
  ) u_b_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (bvalid),
      .in_ready (bready),
      .in_data  ({bid, bresp}),
      .out_valid(bs_valid),
      .out_ready(bs_ready),
      .out_data (bs)
  );

  // ---------------------------------------------------------------------------------------------
  // Beat steering. An open lane whose ARID matches takes the beat while it has room; a beat
  // that matches no open lane opens an idle lane, the one whose VC is not last_vc first. The
  // lane's room is its count before this cycle's send, so no path runs from the output grant
  // to RREADY. A closing lane matches nothing: a new read on a reused ARID opens a new packet.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_match[l] = lane_is_open[l] && (lane_id[l] == rs.id);
    end
  end

  // Lanes in use: both, or lane 0 alone (VC 2) while a fault map is applied.
  logic [Lanes-1:0] lane_use;
  assign lane_use  = one_lane ? Lanes'(1) : '1;

  assign r_hit     = (lane_match != '0);
  assign new_pkt   = rs_valid && !r_hit;
  assign pref_lane = (last_vc_q == VC_RSP_ESCAPE) && !one_lane;
  assign open_ok   = ((lane_idle & lane_use) != '0);
  assign open_lane = (lane_idle[pref_lane] || one_lane) ? pref_lane : !pref_lane;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_open[l] = new_pkt && open_ok && (open_lane == 1'(l));
      lane_push[l] = lane_open[l] || (rs_valid && lane_match[l] && !lane_full[l]);
    end
  end

  assign rs_ready = (lane_push != '0);
  assign r_idx = IdxW'(rs.id);
  assign r_take = rs_ready;
  assign r_last = rs.last;

  // The VC of an open lane is needed: a beat opens a new packet, or a B waits while both VCs
  // carry an open packet. Then the lane that opened first closes with its held beat as the
  // tail, so neither the new packet nor the B waits on the subordinate's next beat of it.
  assign both_open = ((lane_is_open | ~lane_use) == '1);
  assign vc_needed = both_open &&
      (new_pkt || (b_reg_valid_q && ((lane_on_link | ~lane_use) == '1)));

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_close[l] = vc_needed && (older_q == 1'(l));
    end
  end

  // The lane that opened first: a lane opening while the other is not idle is the younger one.
  always_ff @(posedge clk) begin
    if (rst) begin
      older_q <= 1'b0;
    end else if (lane_open != '0) begin
      older_q <= lane_idle[!open_lane] ? open_lane : !open_lane;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    bsn_tgt_rsp_lane #(
        .FLIT_W  (FLIT_W),
        .TGT_ID_W(TGT_ID_W),
        .PROT_W  (ProtW)
    ) u_lane (
        .clk      (clk),
        .rst      (rst),
        .open     (lane_open[l]),
        .push     (lane_push[l]),
        .in_id    (rs.id),
        .in_data  (rs.data),
        .in_resp  (rs.resp),
        .in_prot  (rs.prot),
        .in_last  (rs.last),
        .in_qos   (r_info.qos),
        .hdr_in   (r_hdr[RSP_HDR_USED_W-1:0]),
        .close_req(lane_close[l]),
        .is_idle  (lane_idle[l]),
        .is_open  (lane_is_open[l]),
        .id       (lane_id[l]),
        .full     (lane_full[l]),
        .on_link  (lane_on_link[l]),
        .crd_ok   (crd_ok[l]),
        .can      (lane_can[l]),
        .qos      (lane_qos[l]),
        .flit_type(lane_ftype[l]),
        .flit_data(lane_data[l]),
        .flit_resp(lane_resp[l]),
        .flit_prot(lane_prot[l]),
        .gnt      (lane_gnt[l]),
        .has_flit (lane_has_flit[l])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: lane against lane, whatever the QoS levels of their packets: with both able to
  // go the lane not sent last goes, so a lane closing its packet never holds the other back and
  // both response VCs stay in use. The register changes only when both can go and R is sent.
  // ---------------------------------------------------------------------------------------------
  assign r_sel = (lane_can == '1) ? lane_rr_q : lane_can[1];

  assign r_can = (lane_can != '0);
  assign r_qos = lane_qos[r_sel];

  always_ff @(posedge clk) begin
    if (rst) begin
      lane_rr_q <= 1'b0;
    end else if (gnt_r && lane_can == '1) begin
      lane_rr_q <= !r_sel;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // B: a VC with a credit and no read packet on the link; the VC other than last_vc first.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      b_free[l] = crd_ok[l] && !lane_on_link[l] && lane_use[l];
    end
  end

  assign b_vc       = b_free[pref_lane] ? lane_vc(32'(pref_lane)) : lane_vc(32'(!pref_lane));
  assign b_can      = b_reg_valid_q && (b_free != '0);

  // ---------------------------------------------------------------------------------------------
  // Stage 2: R against B. Each side's pass count is the flits of the other side sent in a row
  // while it could go, cleared when it is sent or cannot go; it belongs to the side, so a change
  // of the winning lane's level does not break the run. With both able to go, a side whose count
  // reached HI_BURST goes, else the higher level, else the side not sent in the last cycle in
  // which both could go (prio_b_q). The two counts are never nonzero together (a count grows
  // only in a cycle that sends the other side, which clears the other's). The HI_BURST compares
  // depend on the count flops only, so the grant adds a few gates after the level compare.
  // ---------------------------------------------------------------------------------------------
  assign both_can   = r_can && b_can;
  assign b_higher   = (b_qos_q > r_qos);
  assign r_higher   = (r_qos > b_qos_q);
  assign pass_r_max = (pass_r_q == PassW'(HI_BURST));
  assign pass_b_max = (pass_b_q == PassW'(HI_BURST));
  assign sel_b      = pass_b_max || (!pass_r_max && (b_higher || (!r_higher && prio_b_q)));
  assign gnt_b      = b_can && (!r_can || sel_b);
  assign gnt_r      = r_can && !gnt_b;

  // Saturating counts; the alternation register follows the cycles in which both can go.
  always_comb begin
    pass_r_d = '0;
    if (r_can && gnt_b && !pass_r_max) begin
      pass_r_d = pass_r_q + PassW'(1);
    end else if (r_can && gnt_b) begin
      pass_r_d = pass_r_q;
    end
    pass_b_d = '0;
    if (b_can && gnt_r && !pass_b_max) begin
      pass_b_d = pass_b_q + PassW'(1);
    end else if (b_can && gnt_r) begin
      pass_b_d = pass_b_q;
    end
    prio_b_d = both_can ? gnt_r : prio_b_q;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pass_r_q <= '0;
      pass_b_q <= '0;
    end else begin
      pass_r_q <= pass_r_d;
      pass_b_q <= pass_b_d;
    end
  end

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_gnt[l] = gnt_r && (r_sel == 1'(l));
    end
  end

  // last_vc: the VC of the last new packet, a lane that opened or a B sent (the order of the
  // headers on the link does not matter); a lane that opens in the cycle a B is sent sets it.
  always_ff @(posedge clk) begin
    if (rst) begin
      prio_b_q  <= 1'b0;
      last_vc_q <= VC_RSP_ESCAPE;
    end else begin
      prio_b_q <= prio_b_d;
      if (lane_open != '0) begin
        last_vc_q <= lane_vc(32'(open_lane));
      end else if (gnt_b) begin
        last_vc_q <= b_vc;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // B response register: the lookup is done when the B leaves its skid buffer.
  // ---------------------------------------------------------------------------------------------
  assign b_id     = bs.id;
  assign b_load   = bs_valid && (!b_reg_valid_q || gnt_b);
  assign bs_ready = b_load;
  assign b_take   = b_load;

  always_comb begin
    b_reg_valid_d = b_reg_valid_q;
    if (b_load) begin
      b_reg_valid_d = 1'b1;
    end else if (gnt_b) begin
      b_reg_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      b_reg_valid_q <= 1'b0;
    end else begin
      b_reg_valid_q <= b_reg_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_reg_flit_q <= b_hdr_flit;
      b_qos_q      <= b_info.qos;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output register (the link stage of the local port)
  // ---------------------------------------------------------------------------------------------
  assign send = gnt_r || gnt_b;

  always_comb begin
    send_vc    = lane_vc(32'(r_sel));
    send_ftype = lane_ftype[r_sel];
    send_data  = lane_data[r_sel];
    send_side  = SideW'(lane_resp[r_sel]);
    send_prot  = lane_prot[r_sel];
    if (gnt_b) begin
      send_vc    = b_vc;
      send_ftype = FLIT_HEAD_TAIL;
      send_data  = b_reg_flit_q;
      send_side  = '0;
      send_prot  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send || (out_valid_q && net_stall);
    end
  end

  // Error injection: the next response head (R header or B) or R beat loaded gets its chosen
  // generated bit inverted, once.
  logic [bsn_ras_pkg::TPAR_BIT:0] inj_hdr_flip;
  logic [              PAR_N-1:0] inj_dpar_flip;

  bsn_ni_inj #(
      .PAR_N(PAR_N)
  ) u_inj (
      .clk      (clk),
      .rst      (rst),
      .arm      (inj_arm),
      .kind     (inj_kind),
      .gran     (inj_gran),
      .load_head(send && flit_is_head(send_ftype)),
      .load_data(send && !gnt_b && !flit_is_head(send_ftype)),
      .hdr_flip (inj_hdr_flip),
      .dpar_flip(inj_dpar_flip),
      .done     (inj_done)
  );

  always_ff @(posedge clk) begin
    if (send) begin
      out_ftype_q <= send_ftype;
      out_vc_q    <= send_vc;
      out_data_q  <= send_data ^ FLIT_W'(inj_hdr_flip);
      out_side_q  <= send_side;
      out_prot_q  <= send_prot ^ ProtW'(inj_dpar_flip);
    end
  end

  assign net_out.valid  = out_valid_q;
  assign net_out.ftype  = out_ftype_q;
  assign net_out.vc     = out_vc_q;
  assign net_out.data   = out_data_q;
  assign net_out.side   = out_side_q;
  assign net_out.dpar   = out_prot_q[PAR_N-1:0];
  assign net_out.poison = out_prot_q[ProtW-1:PAR_N];

  // ---------------------------------------------------------------------------------------------
  // Credit counters of the response VCs, a credit usable in its arrival cycle
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < Lanes; l++) begin : g_crd
    assign crd_inc[l] = net_out.crd_valid && (net_out.crd_vc == lane_vc(l));
    assign crd_dec[l] = send && (send_vc == lane_vc(l));

    bsn_tgt_rsp_crd #(
        .DEPTH(VC_DEPTH)
    ) u_crd (
        .clk  (clk),
        .rst  (rst),
        .dec  (crd_dec[l]),
        .inc  (crd_inc[l]),
        .ok   (crd_raw[l]),
        .count(unused_crd_count[l])
    );

    // While the local router asks to sleep no credit is offered (none arrives meanwhile); while
    // the link is stalled the output register is not free.
    assign crd_ok[l] = crd_raw[l] && !net_hold && !net_stall;
  end

  // RID bits above the entry index are zero for a legal subordinate, and a B always finds its
  // write (both reported by the checker); the upper header half is never sent.
  assign unused_rsp = ^{rs.id, b_hit, r_hdr.rsvd_hi, b_hdr.rsvd_hi, r_par_all};

  assign flit_ready = b_reg_valid_q || (|lane_has_flit);

endmodule
