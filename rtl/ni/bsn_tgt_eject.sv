// bsn_tgt_eject: request ejection of the target NI.
// Function: one VC_DEPTH-flit FIFO per request VC (0: normal class, 1: high class), per-VC packet
// state (at a packet boundary or inside an accepted packet), and one flit out per cycle over both
// VCs. A packet is decided on its header (with 64-bit flits the first header flit is parked in a
// per-VC register and the packet is decided on the second): it is accepted only when the tracker
// has an entry of its class, its AR or AW skid buffer has room, and for a write the write data
// buffer has len + 1 free beats; then the rest of it (the W beats) drains as it arrives. Packets
// of a reserved type, and (with hpar_en) packets whose header fails the check of bsn_ni_hdr_check
// (an HDR_TGT event), are taken to their tail and dropped, needing nothing; a head on a response
// VC is a second HDR_TGT event source (rsp_err). Flits on a response
// VC are taken at once; their credits are returned when no request flit returns one. Class
// selection (bsn_arb_2class): VC 1 wins a tie, except that after HI_BURST high-class packets
// have passed a waiting low-class candidate, VC 0 wins every tie until its packet's tail leaves.
// Latency: a flit on net_in is in its FIFO in the next cycle; the acceptance (acc_valid) of a
// header is combinational from the FIFO head in that cycle. The credit of a flit that leaves a
// FIFO is on net_in.crd_valid in the next cycle (a register); at most one credit per cycle.
// Handshakes: net_in has no ready: the upstream router sends only on credits, so a FIFO never
// overflows. acc_valid and beat_valid are single-cycle events, at most one of them per cycle.
// Invalidation NI (INV_PORT): the packets taken are multicast invalidations (mcast_hdr_t, one
// header flit at every flit width, given on acc_hdr as the equivalent write header: address
// ofs << MCAST_OFS_LSB, len, flit-width size, INCR) and writes (the unrolled copies) of at most
// VC_DEPTH - 1 beats; every other packet, a read included, is dropped like a reserved type.
module bsn_tgt_eject
  import bsn_pkg::*;
  import bsn_tgt_pkg::*;
#(
    parameter int unsigned FLIT_W = 128,
    parameter int unsigned VC_DEPTH = 4,
    parameter bit INV_PORT = 1'b0,  // 1: ejection of an invalidation NI
    parameter int unsigned MESH_X = 4,  // node id = y * MESH_X + x (INV_PORT only)
    // Granules (64 bits) of a flit: one data parity and one poison bit each
    localparam int unsigned PAR_N = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input  logic                          clk,
    input  logic                          rst,
    // This node's coordinates (straps, constant) and the header check enable (RAS_CTRL.HPAR_EN)
    input  coord_t                        node_x,
    input  coord_t                        node_y,
    input  logic                          hpar_en,
    // Header error events (HDR_TGT, one-cycle pulses, registered) with the VC of the packet: a
    // decided request header that fails the check, and a head on a response VC (sunk)
    output logic                          hdr_err,
    output vc_t                           hdr_err_vc,
    output logic                          rsp_err,
    output vc_t                           rsp_err_vc,
    // Request link from the local router: flits in, credits out
           bsn_link_if.rx                 net_in,
    // Acceptance resources: tracker entry per class, AR/AW skid room, write data buffer space
    input  logic                          hi_entry_ok,
    input  logic                          lo_entry_ok,
    input  logic                          ar_ready,
    input  logic                          aw_ready,
    input  logic          [WDB_CNT_W-1:0] wdb_free,
    // Accepted request packet (one header per cycle at most)
    output logic                          acc_valid,
    output logic                          acc_hi,
    output logic                          acc_write,
    output req_hdr_t                      acc_hdr,
    // W beat of an accepted write packet, with the VC it arrived on
    output logic                          beat_valid,
    output logic                          beat_hi,
    output logic                          beat_last,
    output logic          [   FLIT_W-1:0] beat_data,
    output logic          [ FLIT_W/8-1:0] beat_strb,
    output logic          [  2*PAR_N-1:0] beat_prot     // {poison, dpar}, carried
);

  localparam int unsigned SideW = FLIT_W / 8;
  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned ProtW = 2 * bsn_ras_pkg::grans(FLIT_W);
  localparam int unsigned FifoW = ProtW + $bits(flit_type_e) + SideW + FLIT_W;
  localparam int unsigned NumReqVcs = 2;
  localparam int unsigned VcLo = 0;
  localparam int unsigned VcHi = 1;

  if (FLIT_W != 64 && FLIT_W != 128) begin : g_bad_flit_w
    $error("bsn_tgt_eject: FLIT_W must be 64 or 128");
  end
  if (VC_DEPTH < 2) begin : g_bad_vc_depth
    $error("bsn_tgt_eject: VC_DEPTH must be at least 2");
  end

  typedef struct packed {
    logic [ProtW-1:0]  prot;
    flit_type_e        ftype;
    logic [SideW-1:0]  side;
    logic [FLIT_W-1:0] data;
  } ej_flit_t;

  // Per-VC FIFO heads and decoded header
  ej_flit_t                                         head           [NumReqVcs];
  logic     [    HDR_W-1:0]                         hdr_raw        [NumReqVcs];
  logic     [NumReqVcs-1:0]                         empty;
  logic     [NumReqVcs-1:0]                         push;
  logic     [NumReqVcs-1:0]                         gnt;
  req_hdr_t                                         hdr            [NumReqVcs];
  logic     [NumReqVcs-1:0]                         is_rd;
  logic     [NumReqVcs-1:0]                         is_wr;
  logic     [NumReqVcs-1:0]                         is_bad;
  // Per-VC candidates: W beat of an accepted packet, first header flit, acceptable header
  logic     [NumReqVcs-1:0]                         body_cand;
  logic     [NumReqVcs-1:0]                         first_cand;
  logic     [NumReqVcs-1:0]                         hdr_cand;
  logic     [NumReqVcs-1:0]                         cand;
  logic     [NumReqVcs-1:0]                         pkt_end;
  // Per-VC packet state
  logic     [NumReqVcs-1:0]                         in_pkt_q;
  logic     [NumReqVcs-1:0]                         in_pkt_d;
  logic     [NumReqVcs-1:0]                         drop_q;
  logic     [NumReqVcs-1:0]                         drop_d;
  // Starvation guard: the low class's turn (unused here, the grants carry it)
  logic                                             unused_lo_turn;
  // Credit return register
  logic                                             crd_valid_q;
  vc_t                                              crd_vc_q;
  logic     [NumReqVcs-1:0]                         unused_full;
  logic     [NumReqVcs-1:0][$clog2(VC_DEPTH+1)-1:0] unused_count;

  // ---------------------------------------------------------------------------------------------
  // Ejection FIFOs and per-VC packet decode
  // ---------------------------------------------------------------------------------------------
  for (genvar v = 0; v < NumReqVcs; v++) begin : g_vc
    localparam vc_t ThisVc = (v == VcHi) ? VC_REQ_HIGH : VC_REQ_NORMAL;

    ej_flit_t             push_flit;
    logic     [HDR_W-1:0] hdr_bits;
    logic                 hdr_avail;
    logic                 entry_ok;
    logic                 space_ok;
    logic                 res_ok;

    // Flits on response VCs are not expected here (reported by the checker) and not stored.
    assign push[v]         = net_in.valid && (net_in.vc == ThisVc);
    assign push_flit.ftype = net_in.ftype;
    assign push_flit.side  = net_in.side;
    assign push_flit.prot  = {net_in.poison, net_in.dpar};
    assign push_flit.data  = net_in.data;

    bsn_fifo #(
        .WIDTH(FifoW),
        .DEPTH(VC_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst      (rst),
        .push     (push[v]),
        .push_data(push_flit),
        .full     (unused_full[v]),
        .pop      (gnt[v]),
        .pop_data (head[v]),
        .empty    (empty[v]),
        .count    (unused_count[v])
    );

    // A multicast head at the FIFO head: its header is this one flit (INV_PORT only).
    route_hdr_t head_rt;
    route_hdr_t hdr_rt;
    mcast_hdr_t mh;
    req_hdr_t   mc_hdr;
    logic       mc_head;

    assign head_rt = route_hdr_t'(head[v].data[ROUTE_HDR_W-1:0]);
    assign mc_head = INV_PORT && flit_is_head(head[v].ftype) && (head_rt.pkt_type == PKT_MCAST_INV);

    if (HdrFlits == 1) begin : g_hdr_one_flit
      logic unused_mc_head;
      assign unused_mc_head = mc_head;
      assign hdr_bits       = head[v].data;
      assign hdr_avail      = !in_pkt_q[v] && !empty[v];
      assign first_cand[v]  = 1'b0;
    end else begin : g_hdr_two_flits
      // The first header flit (bits [63:0]) waits here for the second one; its credit is
      // returned when it leaves the FIFO, and this register is the one extra slot beyond
      // VC_DEPTH that holds it.
      logic              hdr_lo_vld_q;
      logic              hdr_lo_vld_d;
      logic [FLIT_W-1:0] hdr_lo_q;

      // A multicast header is decided on its first flit (the upper header half is zero).
      assign hdr_bits      = hdr_lo_vld_q ? {head[v].data, hdr_lo_q} : HDR_W'(head[v].data);
      assign hdr_avail     = !in_pkt_q[v] && (hdr_lo_vld_q || mc_head) && !empty[v];
      assign first_cand[v] = !in_pkt_q[v] && !hdr_lo_vld_q && !mc_head && !empty[v];

      always_comb begin
        hdr_lo_vld_d = hdr_lo_vld_q;
        if (gnt[v] && first_cand[v]) begin
          hdr_lo_vld_d = 1'b1;
        end else if (gnt[v] && hdr_cand[v]) begin
          hdr_lo_vld_d = 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (rst) begin
          hdr_lo_vld_q <= 1'b0;
        end else begin
          hdr_lo_vld_q <= hdr_lo_vld_d;
        end
      end

      always_ff @(posedge clk) begin
        if (gnt[v] && first_cand[v]) begin
          hdr_lo_q <= head[v].data;
        end
      end
    end

    // The header as read, and as a write header when it is a multicast one.
    assign hdr_raw[v] = hdr_bits;
    // Write header of a multicast invalidation: the slot offset as the address, its len, the
    // flit width as the size, INCR; the routing and transaction fields as they came.
    assign mh         = mcast_hdr_t'(hdr_bits);
    always_comb begin
      mc_hdr             = '0;
      mc_hdr.rt.pkt_type = mh.rt.pkt_type;
      mc_hdr.rt.vnet     = mh.rt.vnet;
      mc_hdr.rt.qos      = mh.rt.qos;
      mc_hdr.rt.src_x    = mh.rt.src_x;
      mc_hdr.rt.src_y    = mh.rt.src_y;
      mc_hdr.rt.mcast    = mh.rt.mcast;
      mc_hdr.rt.hpar     = mh.rt.hpar;
      mc_hdr.txn         = mh.txn;
      mc_hdr.addr        = addr_t'(mh.ofs) << MCAST_OFS_LSB;
      mc_hdr.len         = PKT_LEN_W'(mh.len);
      mc_hdr.size        = 3'($clog2(FLIT_W / 8));
      mc_hdr.burst       = BURST_INCR;
    end

    assign hdr_rt = route_hdr_t'(hdr_bits[ROUTE_HDR_W-1:0]);
    assign hdr[v] = (INV_PORT && hdr_rt.mcast) ? mc_hdr : req_hdr_t'(hdr_bits);

    // The header check reads the raw header; the fields unused here are its.
    logic unused_mc;
    assign unused_mc = ^{head_rt, hdr_rt, mh};
    // A bad header is neither a read nor a write: its packet is dropped like a reserved type.
    if (INV_PORT) begin : g_inv_types
      assign is_rd[v] = 1'b0;
      assign is_wr[v] = !is_bad[v] && (32'(hdr[v].len) < VC_DEPTH - 1) &&
          ((hdr[v].rt.pkt_type == PKT_WR_REQ) || (hdr[v].rt.pkt_type == PKT_MCAST_INV));
    end else begin : g_tgt_types
      assign is_rd[v] = !is_bad[v] && (hdr[v].rt.pkt_type == PKT_RD_REQ);
      // An atomic request is accepted and drained as a write (header, then its W beats).
      assign is_wr[v] = !is_bad[v] && ((hdr[v].rt.pkt_type == PKT_WR_REQ) ||
                                       (hdr[v].rt.pkt_type == PKT_ATOMIC_REQ));
    end

    // Acceptance at the packet boundary: everything the packet needs must be free now.
    assign entry_ok = (v == VcHi) ? hi_entry_ok : lo_entry_ok;
    assign space_ok = (wdb_free > WDB_CNT_W'(hdr[v].len));  // free >= len + 1

    always_comb begin
      if (is_rd[v]) begin
        res_ok = entry_ok && ar_ready;
      end else if (is_wr[v]) begin
        res_ok = entry_ok && aw_ready && space_ok;
      end else begin
        // Reserved packet type: dropped, needs nothing.
        res_ok = 1'b1;
      end
    end

    assign hdr_cand[v]  = hdr_avail && res_ok;
    assign body_cand[v] = in_pkt_q[v] && !empty[v];
    assign cand[v]      = body_cand[v] || first_cand[v] || hdr_cand[v];
    // The packet ends if this VC is granted: its tail at the FIFO head, not a first header flit.
    assign pkt_end[v]   = !first_cand[v] && flit_is_tail(head[v].ftype);

    // Packet state: a decided header opens the packet unless it is also the tail (a read);
    // the tail of the packet closes it.
    always_comb begin
      in_pkt_d[v] = in_pkt_q[v];
      drop_d[v]   = drop_q[v];
      if (gnt[v] && hdr_cand[v]) begin
        in_pkt_d[v] = !flit_is_tail(head[v].ftype);
        drop_d[v]   = !(is_rd[v] || is_wr[v]);
      end else if (gnt[v] && body_cand[v] && flit_is_tail(head[v].ftype)) begin
        in_pkt_d[v] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_pkt_q <= '0;
      drop_q   <= '0;
    end else begin
      in_pkt_q <= in_pkt_d;
      drop_q   <= drop_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Header check of the header decided this cycle (both header flits at 64-bit flits).
  // ---------------------------------------------------------------------------------------------
  vc_t                  chk_err_vc[NumReqVcs];
  logic [NumReqVcs-1:0] hdr_fire;
  logic [NumReqVcs-1:0] hdr_err_v;

  for (genvar v = 0; v < NumReqVcs; v++) begin : g_chk
    assign hdr_fire[v] = gnt[v] && hdr_cand[v];

    bsn_ni_hdr_check #(
        .IS_RSP(1'b0),
        .MCAST (INV_PORT),
        .MESH_X(MESH_X)
    ) u_hdr_check (
        .clk       (clk),
        .rst       (rst),
        .node_x    (node_x),
        .node_y    (node_y),
        .hpar_en   (hpar_en),
        .hdr       (hdr_raw[v]),
        .hdr_vc    ((v == VcHi) ? VC_REQ_HIGH : VC_REQ_NORMAL),
        .check_fire(hdr_fire[v]),
        .hdr_bad   (is_bad[v]),
        .err_valid (hdr_err_v[v]),
        .err_vc    (chk_err_vc[v])
    );
  end

  // One header is decided per cycle (the grant is one-hot): one event of the check.
  assign hdr_err    = |hdr_err_v;
  assign hdr_err_vc = hdr_err_v[VcHi] ? chk_err_vc[VcHi] : chk_err_vc[VcLo];

  // A response-VC head (sunk below: a response whose destination was corrupted) is a header
  // error too (with the check enabled), its own event, so that it and a decided bad header in
  // the same cycle count as two.
  bsn_err_event #(
      .INFO_W($bits(vc_t))
  ) u_rsp_err (
      .clk(clk),
      .rst(rst),
      .fire(hpar_en && net_in.valid && flit_is_head(
          net_in.ftype
      ) && (net_in.vc >= vc_t'(VCS_PER_VNET))),
      .info(net_in.vc),
      .valid(rsp_err),
      .info_q(rsp_err_vc)
  );

  // ---------------------------------------------------------------------------------------------
  // Class selection: one flit per cycle; VC 1 wins a tie unless the guard favours VC 0. The guard
  // counts high-class packets whose tail leaves while VC 0 is a candidate that loses; after
  // HI_BURST of them VC 0 wins every tie until its packet's tail leaves. A cycle in which VC 0 is
  // no candidate (its packet waits for a resource or a flit) neither counts nor clears.
  // ---------------------------------------------------------------------------------------------
  bsn_arb_2class #(
      .RUN           (HI_BURST),
      .LO_IDLE_CLEARS(1'b0)
  ) u_class_arb (
      .clk    (clk),
      .rst    (rst),
      .req_lo (cand[VcLo]),
      .req_hi (cand[VcHi]),
      .lo_end (pkt_end[VcLo]),
      .hi_end (pkt_end[VcHi]),
      .gnt_lo (gnt[VcLo]),
      .gnt_hi (gnt[VcHi]),
      .lo_turn(unused_lo_turn)
  );

  // ---------------------------------------------------------------------------------------------
  // Response-VC flits (a response with a corrupted destination) are sunk on arrival: each is
  // counted as an owed credit of its VC, returned in a cycle without a request-flit credit (the
  // router sends such flits only on credits, so an owed count never exceeds VC_DEPTH).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned OweW = $clog2(VC_DEPTH + 1);
  localparam int unsigned RspVcs = 2;
  logic [RspVcs-1:0][OweW-1:0] owe_q;
  logic [RspVcs-1:0]           owe_ret;
  logic                        owe_any;

  assign owe_any = (owe_q[0] != '0) || (owe_q[1] != '0);

  for (genvar r = 0; r < RspVcs; r++) begin : g_owe
    localparam vc_t RspVc = (r == 0) ? VC_RSP_ESCAPE : VC_RSP_ADAPTIVE;
    logic arrive;

    assign arrive     = net_in.valid && (net_in.vc == RspVc);
    // The escape VC's owed credits go first.
    assign owe_ret[r] = !(|gnt) && (owe_q[r] != '0) && ((r == 0) || (owe_q[0] == '0));

    always_ff @(posedge clk) begin
      if (rst) begin
        owe_q[r] <= '0;
      end else begin
        owe_q[r] <= owe_q[r] + OweW'(arrive) - OweW'(owe_ret[r]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Credit return: one credit for the flit that left a FIFO, else one owed response-VC credit,
  // from a register.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      crd_valid_q <= 1'b0;
      crd_vc_q    <= VC_REQ_NORMAL;
    end else begin
      crd_valid_q <= (|gnt) || owe_any;
      if (|gnt) begin
        crd_vc_q <= gnt[VcHi] ? VC_REQ_HIGH : VC_REQ_NORMAL;
      end else begin
        crd_vc_q <= owe_ret[0] ? VC_RSP_ESCAPE : VC_RSP_ADAPTIVE;
      end
    end
  end

  assign net_in.crd_valid = crd_valid_q;
  assign net_in.crd_vc = crd_vc_q;

  // ---------------------------------------------------------------------------------------------
  // Outputs: the granted VC's header or W beat.
  // ---------------------------------------------------------------------------------------------
  assign acc_valid  = (gnt[VcLo] && hdr_cand[VcLo] && (is_rd[VcLo] || is_wr[VcLo])) ||
                      (gnt[VcHi] && hdr_cand[VcHi] && (is_rd[VcHi] || is_wr[VcHi]));
  assign acc_hi = gnt[VcHi];
  assign acc_write = gnt[VcHi] ? is_wr[VcHi] : is_wr[VcLo];
  assign acc_hdr = gnt[VcHi] ? hdr[VcHi] : hdr[VcLo];

  assign beat_valid = (gnt[VcLo] && body_cand[VcLo] && !drop_q[VcLo]) ||
                      (gnt[VcHi] && body_cand[VcHi] && !drop_q[VcHi]);
  assign beat_hi = gnt[VcHi];
  assign beat_last = flit_is_tail(gnt[VcHi] ? head[VcHi].ftype : head[VcLo].ftype);
  assign beat_data = gnt[VcHi] ? head[VcHi].data : head[VcLo].data;
  assign beat_strb = gnt[VcHi] ? head[VcHi].side : head[VcLo].side;
  assign beat_prot = gnt[VcHi] ? head[VcHi].prot : head[VcLo].prot;

endmodule
