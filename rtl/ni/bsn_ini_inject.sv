// Injection stage of the initiator NI: request queues, W path, per-VC sequencing, credits and
// the output register that drives the local link.
// Function: read-request headers wait in one queue per request VC, write parts (mapped and
// unmapped) in one write queue in AW order. W beats are accepted only after their AW (a count of
// AW minus WLAST handshakes gates w_ready) into a two-entry FIFO and are attached to the
// write parts in order, len+1 beats per part. Per VC a packet is contiguous: at a packet boundary
// a round-robin arbiter picks the read queue head or the current write part (once its first W
// beat is present); mid-packet only that packet continues. Each cycle the link arbiter picks one
// VC that has a flit ready and a credit, VC 1 (high class) first; after LINK_HI_RUN VC 1 flits
// in a row while VC 0 waits, VC 0 goes (bsn_arb_2class); the flit goes to the output register.
// Unmapped write parts drain their W beats locally (lerr_valid with their slot one cycle after
// the last beat); a part leaving the write queue gives wtaken_valid with its slot a cycle later.
// Latency: a header pushed at edge t is on the link from edge t+1; a W beat accepted at edge t
// is on the link from edge t+1 at the earliest; header flits carry a zero sideband.
// Protection: W granule parity is generated as a beat enters the W FIFO and travels with it and
// its poison (zero on headers); hpar and tpar are generated from the queue heads before the
// output register, where bsn_ni_inj inverts an armed injection's bit.
// Multicast: a multicast write part (wr_mc) sends one header flit (mcast_hdr_t, its port set at
// this node from the destination set) and then its beats as a unicast write does. An unrolled
// one (wr_unroll, a fault map in use) loads its beats into the multicast beat buffer and is sent
// as one unicast write copy per destination (bsn_ini_mc_unroll), popped after the last copy.
// Handshakes: rd_push/wr_push only while the queue is not full; w_valid/w_ready (AXI); the
// link has no ready: a flit is sent on a VC only with a credit (bsn_credit_cnt per VC).
module bsn_ini_inject #(
    parameter int unsigned MESH_X      = 4,
    parameter int unsigned FLIT_W      = 128,
    parameter int unsigned VC_DEPTH    = 4,
    parameter int unsigned ROB_ENTRIES = 64,
    parameter int unsigned SLOT_W      = $clog2(ROB_ENTRIES),
    parameter int unsigned SIDE_W      = FLIT_W / 8,
    parameter int unsigned PAR_N       = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input logic clk,
    input logic rst,
    // Applied node-bypass fault configuration (route of unrolled multicast copies)
    input bsn_pkg::byp_cfg_t fault_cfg,
    // Read-request parts from the allocator
    input logic rd_push,
    input logic rd_vc_class,  // 0: VC_REQ_NORMAL, 1: VC_REQ_HIGH
    input bsn_pkg::req_hdr_t rd_hdr,
    output logic [1:0] rdq_full,  // per request VC class
    // Write-request parts from the allocator
    input logic wr_push,
    input logic wr_vc_class,
    input logic wr_decerr,  // unmapped: drain the W beats locally
    input bsn_pkg::req_hdr_t wr_hdr,
    input logic wr_mc,  // multicast part: one mcast_hdr_t header flit
    input bsn_pkg::mcast_mask_t wr_mc_set,  // its destination set
    input logic wr_unroll,  // multicast part sent as unicast copies
    output logic wrq_full,
    // AW handshake of the write path (permits one more write's W beats)
    input logic aw_accept,
    // AXI W channel
    input logic w_valid,
    output logic w_ready,
    input logic [FLIT_W-1:0] w_data,
    input logic [SIDE_W-1:0] w_strb,
    input logic w_last,
    input logic [PAR_N-1:0] w_poison,
    // Request link to the local router (output register)
    output logic out_valid,
    output bsn_pkg::flit_type_e out_ftype,
    output bsn_pkg::vc_t out_vc,
    output logic [FLIT_W-1:0] out_data,
    output logic [SIDE_W-1:0] out_side,
    output logic [PAR_N-1:0] out_dpar,
    output logic [PAR_N-1:0] out_poison,
    input logic crd_valid,
    input bsn_pkg::vc_t crd_vc,
    // Local completion of an unmapped write part
    output logic lerr_valid,
    output logic [SLOT_W-1:0] lerr_slot,
    // Every W beat of a write part taken, the part gone from the write queue
    output logic wtaken_valid,
    output logic [SLOT_W-1:0] wtaken_slot,
    // Sleep handshake of the local router: credit mask (no flit sent while high), a flit ready
    // on some request VC, and idle (queues, W path and output register empty, credits back)
    input logic net_hold = 1'b0,
    output logic flit_ready,
    // Link stall (tile link multiplexer): the output register keeps its flit, nothing is sent
    input logic net_stall = 1'b0,
    output logic inj_idle,
    // Error injection (bsn_ni_inj): arm pulse for this NI, kind, granule; done pulse
    input logic inj_arm = 1'b0,
    input logic [1:0] inj_kind = '0,
    input logic inj_gran = 1'b0,
    output logic inj_done
);
  import bsn_pkg::*;

  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned NumReqVcs = VCS_PER_VNET;  // request VC k = class k
  localparam int unsigned RdQDepth = 2;
  localparam int unsigned WrQDepth = 2;
  localparam int unsigned WFifoDepth = 2;
  // VC 1 flits sent in a row while VC 0 also requests before VC 0 is sent (starvation bound).
  localparam int unsigned LinkHiRun = 4;
  // AW accepted and WLAST not yet accepted: at most the two requests of the AW input FIFO
  // plus one per reorder slot.
  localparam int unsigned WPendW = $clog2(ROB_ENTRIES + 3) + 1;

  if (FLIT_W != 64 && FLIT_W != 128) begin : g_bad_flit_w
    $error("bsn_ini_inject: FLIT_W must be 64 or 128");
  end
  if (VC_DEPTH < 1) begin : g_bad_vc_depth
    $error("bsn_ini_inject: VC_DEPTH must be at least 1");
  end
  if (NumReqVcs != 2) begin : g_bad_vcs
    $error("bsn_ini_inject: two request VCs (normal and high class) are expected");
  end

  // Write queue entry.
  typedef struct packed {
    logic        vc_class;
    logic        decerr;
    logic        mc;
    logic        un;
    mcast_mask_t mc_set;
    req_hdr_t    hdr;
  } wr_part_t;

  localparam int unsigned WrPartW = $bits(wr_part_t);
  localparam int unsigned WBeatW = 2 * PAR_N + SIDE_W + FLIT_W;

  // Header flit k of a header (low bits first).
  function automatic logic [FLIT_W-1:0] hdr_flit(req_hdr_t hdr, logic idx);
    logic [HDR_W-1:0] bits;
    bits = hdr;
    if (HdrFlits == 1 || !idx) begin
      return bits[FLIT_W-1:0];
    end
    return bits[HDR_W-1-:FLIT_W];
  endfunction

  // Multicast header of a write part: routing fields as the unicast header's, except the port
  // set at this node (the source) in place of the destination coordinates; upper half zero.
  function automatic logic [HDR_W-1:0] mc_hdr(
      logic [QOS_LEVEL_W-1:0] qos, coord_t src_x, coord_t src_y, txn_hdr_t txn,
      logic [MCAST_OFS_W-1:0] ofs, logic [MCAST_LEN_W-1:0] len, mcast_mask_t set);
    mcast_hdr_t m;
    m             = '0;
    m.rt.pkt_type = PKT_MCAST_INV;
    m.rt.vnet     = VNET_REQ;
    m.rt.qos      = qos;
    m.rt.route    = PORT_L;
    m.rt.ports    = mcast_port_set(MESH_X, src_x, src_y, set);
    m.rt.src_x    = src_x;
    m.rt.src_y    = src_y;
    m.rt.mcast    = 1'b1;
    m.txn         = txn;
    m.dst_mask    = set;
    m.ofs         = ofs;
    m.len         = len;
    return m;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Read-request queues, one per VC
  // -----------------------------------------------------------------------------------------
  logic     [NumReqVcs-1:0][$clog2(RdQDepth+1)-1:0] unused_rdq_count;
  logic     [NumReqVcs-1:0]                         rdq_push;
  logic     [NumReqVcs-1:0]                         rdq_pop;
  logic     [NumReqVcs-1:0]                         rdq_empty;
  req_hdr_t [NumReqVcs-1:0]                         rdq_head;

  for (genvar v = 0; v < NumReqVcs; v++) begin : g_rdq
    assign rdq_push[v] = rd_push && (rd_vc_class == 1'(v));

    bsn_fifo #(
        .WIDTH(HDR_W),
        .DEPTH(RdQDepth)
    ) u_rdq (
        .clk      (clk),
        .rst      (rst),
        .push     (rdq_push[v]),
        .push_data(rd_hdr),
        .full     (rdq_full[v]),
        .pop      (rdq_pop[v]),
        .pop_data (rdq_head[v]),
        .empty    (rdq_empty[v]),
        .count    (unused_rdq_count[v])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Write queue (parts in AW order)
  // -----------------------------------------------------------------------------------------
  logic     [$clog2(WrQDepth+1)-1:0] unused_wrq_count;
  wr_part_t                          wrq_in;
  wr_part_t                          wrq_head;
  logic                              wrq_pop;
  logic                              wrq_empty;

  assign wrq_in = '{
          vc_class: wr_vc_class,
          decerr: wr_decerr,
          mc: wr_mc,
          un: wr_unroll,
          mc_set: wr_mc_set,
          hdr: wr_hdr
      };

  bsn_fifo #(
      .WIDTH(WrPartW),
      .DEPTH(WrQDepth)
  ) u_wrq (
      .clk      (clk),
      .rst      (rst),
      .push     (wr_push),
      .push_data(wrq_in),
      .full     (wrq_full),
      .pop      (wrq_pop),
      .pop_data (wrq_head),
      .empty    (wrq_empty),
      .count    (unused_wrq_count)
  );

  // -----------------------------------------------------------------------------------------
  // W input: gate by AW, two-entry FIFO
  // -----------------------------------------------------------------------------------------
  logic [                WPendW-1:0] w_pend_q;
  logic [                WPendW-1:0] w_pend_d;
  logic                              w_allowed_q;
  logic                              w_fifo_ready;
  logic                              w_accept;
  logic                              w_beat_valid;
  logic                              w_beat_pop;
  logic [                WBeatW-1:0] w_beat;
  logic [                FLIT_W-1:0] w_beat_data;
  logic [                SIDE_W-1:0] w_beat_strb;
  logic [               2*PAR_N-1:0] w_beat_prot;
  // Even parity of each granule of the accepted beat (a 6-level XOR tree before the FIFO write).
  logic [                 PAR_N-1:0] w_par;
  logic [bsn_ras_pkg::MAX_GRANS-1:0] w_par_all;

  assign w_ready   = w_fifo_ready && w_allowed_q;
  assign w_accept  = w_valid && w_ready;
  assign w_par_all = bsn_ras_pkg::gran_parity(bsn_ras_pkg::MAX_DATA_W'(w_data));
  assign w_par     = w_par_all[PAR_N-1:0];
  logic unused_w_par;
  assign unused_w_par = ^w_par_all;

  // AW handshakes minus WLAST handshakes; W is accepted only while this is non-zero, so a W beat
  // is accepted at the earliest in the cycle after its AW handshake.
  always_comb begin
    w_pend_d = w_pend_q;
    if (aw_accept && !(w_accept && w_last)) begin
      w_pend_d = w_pend_q + WPendW'(1);
    end else if (!aw_accept && (w_accept && w_last)) begin
      w_pend_d = w_pend_q - WPendW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      w_pend_q    <= '0;
      w_allowed_q <= 1'b0;
    end else begin
      w_pend_q    <= w_pend_d;
      w_allowed_q <= (w_pend_d != '0);
    end
  end

  // A two-entry FIFO rather than a register slice: the pop (decided by the link arbitration late
  // in the cycle) moves a read pointer only, and no data register has its enable on that path.
  logic                            w_fifo_full;
  logic                            w_fifo_empty;
  logic [$clog2(WFifoDepth+1)-1:0] unused_w_count;

  bsn_fifo #(
      .WIDTH(WBeatW),
      .DEPTH(WFifoDepth)
  ) u_w_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (w_accept),
      .push_data({w_poison, w_par, w_strb, w_data}),
      .full     (w_fifo_full),
      .pop      (w_beat_pop),
      .pop_data (w_beat),
      .empty    (w_fifo_empty),
      .count    (unused_w_count)
  );

  assign w_fifo_ready = !w_fifo_full;
  assign w_beat_valid = !w_fifo_empty;
  assign w_beat_data  = w_beat[FLIT_W-1:0];
  assign w_beat_strb  = w_beat[FLIT_W+:SIDE_W];
  assign w_beat_prot  = w_beat[WBeatW-1-:2*PAR_N];

  // -----------------------------------------------------------------------------------------
  // Write sequencer: header flits, then len+1 beats of the write queue head; an unmapped part
  // drains its beats.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned HdrCntW = 2;

  logic [  HdrCntW-1:0] wr_hdr_cnt_q;  // header flits of the head part already sent
  logic [  HdrCntW-1:0] wr_hdr_cnt_d;
  logic [PKT_LEN_W-1:0] wr_beat_q;  // beats of the head part already sent or drained
  logic [PKT_LEN_W-1:0] wr_beat_d;
  logic                 wr_mapped;
  logic                 wr_drain;
  logic                 wr_started;
  logic                 wr_hdr_left;
  logic                 wr_beat_last;
  logic                 wr_start_ok;
  logic                 wr_next_ok;

  // Unrolled multicast part at the head: beat buffer and copy sequence.
  logic                 un_head;
  logic                 un_load;
  logic                 un_loaded;
  logic                 un_cp_ok;
  logic [    HDR_W-1:0] un_cp_hdr;
  logic                 un_last_copy;
  logic                 un_copy_done;
  logic [   WBeatW-1:0] un_beat;
  logic                 beat_step;

  assign un_head = !wrq_empty && wrq_head.un;
  assign wr_mapped = !wrq_empty && !wrq_head.decerr;
  assign wr_drain = !wrq_empty && wrq_head.decerr && w_beat_valid;
  assign wr_started = (wr_hdr_cnt_q != '0);
  // A multicast header is one flit; an unrolled copy has a unicast header.
  assign wr_hdr_left  = (wr_hdr_cnt_q != ((wrq_head.mc && !wrq_head.un) ? HdrCntW'(1) :
                                          HdrCntW'(HdrFlits)));
  assign wr_beat_last = (wr_beat_q == wrq_head.hdr.len);
  // A part starts only when its first W beat is present, so it does not hold its VC waiting.
  assign wr_start_ok  = wr_mapped && !wr_started && (un_head ? (un_loaded && un_cp_ok) :
                                                                  w_beat_valid);
  assign wr_next_ok = wr_hdr_left || un_head || w_beat_valid;

  // -----------------------------------------------------------------------------------------
  // Per-VC packet state and packet selection
  // -----------------------------------------------------------------------------------------
  logic [NumReqVcs-1:0] rd_busy_q;  // 64-bit flits: read HEAD sent, TAIL pending
  logic [NumReqVcs-1:0] rd_busy_d;
  logic [NumReqVcs-1:0] wr_on_vc;
  logic [NumReqVcs-1:0] vc_mid;
  logic [NumReqVcs-1:0] rd_start;
  logic [NumReqVcs-1:0] wr_start;
  logic [NumReqVcs-1:0] pick_rd;
  logic [NumReqVcs-1:0] pick_wr;
  logic [NumReqVcs-1:0] src_rd;
  logic [NumReqVcs-1:0] src_wr;
  logic [NumReqVcs-1:0] flit_ok;
  logic [NumReqVcs-1:0] crd_avail;
  logic [NumReqVcs-1:0] link_req;
  logic [NumReqVcs-1:0] link_gnt;
  logic [NumReqVcs-1:0] vc_send;
  logic [NumReqVcs-1:0] crd_full;

  for (genvar v = 0; v < NumReqVcs; v++) begin : g_vc
    logic [$clog2(VC_DEPTH+1)-1:0] crd_count;
    logic [                   1:0] pkt_req;
    logic [                   1:0] pkt_gnt;

    assign wr_on_vc[v] = wr_mapped && wr_started && (wrq_head.vc_class == 1'(v));
    assign vc_mid[v]   = rd_busy_q[v] || wr_on_vc[v];
    assign rd_start[v] = !rdq_empty[v] && !vc_mid[v];
    assign wr_start[v] = wr_start_ok && (wrq_head.vc_class == 1'(v)) && !vc_mid[v];

    // Packet-boundary arbiter of this VC: bit 0 read queue, bit 1 write part.
    assign pkt_req     = {wr_start[v], rd_start[v]};

    bsn_arb_rr #(
        .N(2)
    ) u_pkt_arb (
        .clk   (clk),
        .rst   (rst),
        .req   (pkt_req),
        .update(vc_send[v] && !vc_mid[v]),
        .gnt   (pkt_gnt)
    );

    assign pick_rd[v] = pkt_gnt[0];
    assign pick_wr[v] = pkt_gnt[1];
    assign src_rd[v] = rd_busy_q[v] || (!vc_mid[v] && pick_rd[v]);
    assign src_wr[v] = wr_on_vc[v] || (!vc_mid[v] && pick_wr[v]);
    assign flit_ok[v] = rd_busy_q[v] || (wr_on_vc[v] && wr_next_ok) ||
                        (!vc_mid[v] && (rd_start[v] || wr_start[v]));
    assign link_req[v] = flit_ok[v] && crd_avail[v] && !net_hold && !net_stall;
    assign crd_full[v] = (crd_count == ($clog2(VC_DEPTH + 1))'(VC_DEPTH));

    bsn_credit_cnt #(
        .DEPTH(VC_DEPTH)
    ) u_credit (
        .clk  (clk),
        .rst  (rst),
        .dec  (vc_send[v]),
        .inc  (crd_valid && (crd_vc == vc_t'(v))),
        .count(crd_count),
        .avail(crd_avail[v])
    );
  end

  // Link arbiter: one flit per cycle among the VCs with a flit and a credit, VC 1 first; after
  // LinkHiRun cycles in a row in which both request and VC 1 is sent, VC 0 goes. The guard flag
  // is a register, so the priority is two gates on the requests. A VC that requests keeps
  // requesting until it is sent (its flit and credit stay), so VC 0 waits at most LinkHiRun
  // cycles.
  logic unused_lo_turn;

  bsn_arb_2class #(
      .RUN           (LinkHiRun),
      .LO_IDLE_CLEARS(1'b1)
  ) u_link_arb (
      .clk    (clk),
      .rst    (rst),
      .req_lo (link_req[0]),
      .req_hi (link_req[1]),
      .lo_end (1'b1),
      .hi_end (1'b1),
      .gnt_lo (link_gnt[0]),
      .gnt_hi (link_gnt[1]),
      .lo_turn(unused_lo_turn)
  );

  assign vc_send = link_gnt;

  // -----------------------------------------------------------------------------------------
  // Flit selection
  // -----------------------------------------------------------------------------------------
  // Header protection of every queue head (XOR trees in parallel with the link arbitration, from
  // the queue registers).
  req_hdr_t [NumReqVcs-1:0] rdq_prot;
  req_hdr_t                 wrq_prot;

  for (genvar v = 0; v < NumReqVcs; v++) begin : g_rd_prot
    assign rdq_prot[v] = bsn_ras_pkg::hdr_protect(rdq_head[v], 1'b0);
  end
  // A multicast head is protected like a unicast write (its upper half is zero).
  assign wrq_prot = bsn_ras_pkg::hdr_protect(
      wrq_head.mc ? mc_hdr(
          wrq_head.hdr.rt.qos,
          wrq_head.hdr.rt.src_x,
          wrq_head.hdr.rt.src_y,
          wrq_head.hdr.txn,
          wrq_head.hdr.addr[MCAST_OFS_LSB+:MCAST_OFS_W],
          wrq_head.hdr.len[MCAST_LEN_W-1:0],
          wrq_head.mc_set
      ) : wrq_head.hdr,
      1'b0
  );

  logic                     send_any;
  logic                     send_vc;  // granted VC class
  logic                     send_rd;
  logic                     send_wr;
  logic                     send_wr_hdr;
  logic                     send_wr_beat;
  logic                     rd_flit_idx;
  logic                     rd_flit_tail;
  flit_type_e               nxt_ftype;
  logic       [ FLIT_W-1:0] nxt_data;
  logic       [ SIDE_W-1:0] nxt_side;
  logic       [2*PAR_N-1:0] nxt_prot;

  assign send_any     = |vc_send;
  assign send_vc      = vc_send[1];
  assign send_rd      = |(vc_send & src_rd);
  assign send_wr      = |(vc_send & src_wr);
  assign send_wr_hdr  = send_wr && wr_hdr_left;
  assign send_wr_beat = send_wr && !wr_hdr_left;
  assign rd_flit_idx  = rd_busy_q[send_vc];
  assign rd_flit_tail = (HdrFlits == 1) || rd_flit_idx;

  always_comb begin
    nxt_ftype = FLIT_BODY;
    nxt_data  = w_beat_data;
    nxt_side  = '0;
    nxt_prot  = '0;
    if (send_rd) begin
      nxt_data = hdr_flit(rdq_prot[send_vc], rd_flit_idx);
      if (HdrFlits == 1) begin
        nxt_ftype = FLIT_HEAD_TAIL;
      end else begin
        nxt_ftype = rd_flit_idx ? FLIT_TAIL : FLIT_HEAD;
      end
    end else if (send_wr_hdr) begin
      nxt_data  = hdr_flit(un_head ? req_hdr_t'(un_cp_hdr) : wrq_prot, wr_hdr_cnt_q[0]);
      nxt_ftype = wr_started ? FLIT_BODY : FLIT_HEAD;
    end else if (un_head) begin
      nxt_data  = un_beat[FLIT_W-1:0];
      nxt_side  = un_beat[FLIT_W+:SIDE_W];
      nxt_prot  = un_beat[WBeatW-1-:2*PAR_N];
      nxt_ftype = wr_beat_last ? FLIT_TAIL : FLIT_BODY;
    end else begin
      nxt_side  = w_beat_strb;
      nxt_prot  = w_beat_prot;
      nxt_ftype = wr_beat_last ? FLIT_TAIL : FLIT_BODY;
    end
  end

  // Read queue pops with the packet's last header flit.
  for (genvar v = 0; v < NumReqVcs; v++) begin : g_rd_pop
    assign rdq_pop[v] = vc_send[v] && src_rd[v] && rd_flit_tail;
  end

  always_comb begin
    rd_busy_d = rd_busy_q;
    if (HdrFlits > 1 && send_rd) begin
      rd_busy_d[send_vc] = !rd_flit_idx;
    end
  end

  // Write sequencer next state.
  logic wr_beat_done;

  // A beat of the head part sent or drained; the W FIFO pops for it unless the beats come from
  // the multicast beat buffer, which itself pops the FIFO while it loads.
  assign beat_step    = send_wr_beat || wr_drain;
  assign w_beat_pop   = (beat_step && !un_head) || un_load;
  assign wr_beat_done = beat_step && wr_beat_last;
  assign un_copy_done = wr_beat_done && un_head;
  assign wrq_pop      = wr_beat_done && (!un_head || un_last_copy);

  bsn_ini_mc_unroll #(
      .MESH_X  (MESH_X),
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH),
      .BEAT_W  (WBeatW)
  ) u_unroll (
      .clk         (clk),
      .rst         (rst),
      .fault_cfg   (fault_cfg),
      .head_valid  (un_head),
      .head_hdr    (wrq_head.hdr),
      .head_set    (wrq_head.mc_set),
      .w_beat_valid(w_beat_valid),
      .w_beat      (w_beat),
      .load_pop    (un_load),
      .loaded      (un_loaded),
      .cp_ok       (un_cp_ok),
      .cp_hdr      (un_cp_hdr),
      .last_copy   (un_last_copy),
      .copy_done   (un_copy_done),
      .part_pop    (wrq_pop),
      .beat_idx    (wr_beat_q),
      .beat_out    (un_beat)
  );

  always_comb begin
    wr_hdr_cnt_d = wr_hdr_cnt_q;
    wr_beat_d    = wr_beat_q;
    if (send_wr_hdr) begin
      wr_hdr_cnt_d = wr_hdr_cnt_q + HdrCntW'(1);
    end
    if (beat_step) begin
      wr_beat_d = wr_beat_q + PKT_LEN_W'(1);
    end
    if (wr_beat_done) begin
      wr_hdr_cnt_d = '0;
      wr_beat_d    = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_busy_q    <= '0;
      wr_hdr_cnt_q <= '0;
      wr_beat_q    <= '0;
    end else begin
      rd_busy_q    <= rd_busy_d;
      wr_hdr_cnt_q <= wr_hdr_cnt_d;
      wr_beat_q    <= wr_beat_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Output register (the link stage) and local write completion
  // -----------------------------------------------------------------------------------------
  logic                     out_valid_q;
  flit_type_e               out_ftype_q;
  vc_t                      out_vc_q;
  logic       [ FLIT_W-1:0] out_data_q;
  logic       [ SIDE_W-1:0] out_side_q;
  logic       [2*PAR_N-1:0] out_prot_q;
  logic                     lerr_valid_q;
  logic       [ SLOT_W-1:0] lerr_slot_q;
  logic                     lerr_fire;
  logic                     wtaken_valid_q;
  logic       [ SLOT_W-1:0] wtaken_slot_q;

  assign lerr_fire = wr_drain && wr_beat_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q    <= 1'b0;
      lerr_valid_q   <= 1'b0;
      wtaken_valid_q <= 1'b0;
    end else begin
      out_valid_q    <= send_any || (out_valid_q && net_stall);
      lerr_valid_q   <= lerr_fire;
      wtaken_valid_q <= wrq_pop;
    end
  end

  // Error injection: the next request head or W beat loaded gets its chosen generated bit
  // inverted, once.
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
      .load_head(send_any && flit_is_head(nxt_ftype)),
      .load_data(send_wr_beat),
      .hdr_flip (inj_hdr_flip),
      .dpar_flip(inj_dpar_flip),
      .done     (inj_done)
  );

  always_ff @(posedge clk) begin
    if (send_any) begin
      out_ftype_q <= nxt_ftype;
      out_vc_q    <= send_vc ? VC_REQ_HIGH : VC_REQ_NORMAL;
      out_data_q  <= nxt_data ^ FLIT_W'(inj_hdr_flip);
      out_side_q  <= nxt_side;
      out_prot_q  <= nxt_prot ^ (2 * PAR_N)'(inj_dpar_flip);
    end
  end

  always_ff @(posedge clk) begin
    if (lerr_fire) begin
      lerr_slot_q <= wrq_head.hdr.txn.tag[SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (wrq_pop) begin
      wtaken_slot_q <= wrq_head.hdr.txn.tag[SLOT_W-1:0];
    end
  end

  assign out_valid = out_valid_q;
  assign out_ftype = out_ftype_q;
  assign out_vc = out_vc_q;
  assign out_data = out_data_q;
  assign out_side = out_side_q;
  assign out_dpar = out_prot_q[PAR_N-1:0];
  assign out_poison = out_prot_q[2*PAR_N-1:PAR_N];
  assign lerr_valid = lerr_valid_q;
  assign lerr_slot = lerr_slot_q;
  assign wtaken_valid = wtaken_valid_q;
  assign wtaken_slot = wtaken_slot_q;

  // Clock gating and fabric drain status.
  assign flit_ready = |flit_ok;
  assign inj_idle   = (&rdq_empty) && wrq_empty && w_fifo_empty && (w_pend_q == '0) &&
                      (rd_busy_q == '0) && !out_valid_q && !lerr_valid_q && !wtaken_valid_q &&
                      (&crd_full);

endmodule
