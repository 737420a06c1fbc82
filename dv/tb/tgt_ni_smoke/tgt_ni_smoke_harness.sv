// tgt_ni_smoke_harness: one target NI with its bring-up environment, for one configuration.
// Request driver: builds request packets (tgt_ni_smoke_pkg::tgt_ni_req) and sends their flits
// on the request link under credit flow control, interleaving the two request VCs flit by flit.
// Subordinate: an AXI4 memory model with random ready, R beats from a data pattern of the
// address, optional R interleaving across IDs, SLVERR and DECERR address windows, B per AWID in
// AW order. It checks every AR, AW and W against the request that the driver sent.
// Response checker: reassembles response packets per VC, checks every header field and beat
// against the request from the specification (destination, route, tag, stream, QoS, beat
// offset, data, response code), B order per ordering stream, and returns credits after a random
// delay. It also checks the low-class cap at the AXI port and measures latency and throughput.
// Response bandwidth tests (rsp_stream, rsp_interleave and their _loop6 forms): RREADY over a
// window after warm-up, and every read answered by exactly one response packet (header, beats
// from offset 0, tail), checked against the specification, not against the design.
// Response lane tests (rsp_shared_vc, rsp_hold_close, rsp_third_id, rsp_b_open): the subordinate
// interleaves two or three ARIDs, leaves gaps before beats or returns B between R beats; every
// response flit (VC, head, body or tail, read and beat) is checked against the specification's
// lane rules (tgt_ni_rsp_lane_model, a cycle model); in rsp_shared_vc the network side holds the
// escape VC's credits while an adaptive read packet is open, and every read must complete within
// the watchdog.
module tgt_ni_smoke_harness
  import bsn_pkg::*;
  import tgt_ni_smoke_pkg::*;
#(
    parameter string       NAME        = "server",
    parameter int unsigned MESH_X      = 4,
    parameter int unsigned X           = 1,
    parameter int unsigned Y           = 0,
    parameter int unsigned FLIT_W      = 128,
    parameter int unsigned VC_DEPTH    = 4,
    parameter int unsigned TRK_ENTRIES = 32,
    parameter int unsigned HI_RESERVED = 4
) (
    input  logic        clk,
    input  logic        rst,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned SideW = FLIT_W / 8;
  // Server-mesh ID width: the top bit is the exclusive range, ordinary AWIDs {0, node, stream}.
  localparam int unsigned IdW = 9;
  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned SrcIdW = IdW - 1 - STREAM_W;
  localparam int unsigned Period = 10;

  typedef struct {
    flit_type_e        ftype;
    logic [FLIT_W-1:0] data;
    logic [SideW-1:0]  side;
    int                req_id;
    bit                deciding;    // the flit on which the NI decides the packet
    bit                first_beat;  // the first W beat of a write
  } tb_flit_t;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  bsn_link_if #(.FLIT_W(FLIT_W)) req_link ();
  bsn_link_if #(.FLIT_W(FLIT_W)) rsp_link ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (IdW)
  ) axi ();
  logic        [7:0] lo_cap;
  // Header error events of the NI (HDR_TGT): one per corrupted packet the driver sent, none
  // otherwise (header check enabled, its reset value).
  logic              hdr_err;
  vc_t               hdr_err_vc;
  logic              rsp_err;
  vc_t               rsp_err_vc;
  int unsigned       hdr_events;
  int unsigned       rsp_events;
  int unsigned       bad_sent;

  bsn_tgt_ni #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_X),       // the bench models a square mesh
      .FLIT_W     (FLIT_W),
      .VC_DEPTH   (VC_DEPTH),
      .TGT_ID_W   (IdW),
      .TRK_ENTRIES(TRK_ENTRIES),
      .HI_RESERVED(HI_RESERVED)
  ) u_dut (
      .clk       (clk),
      .rst       (rst),
      .node_x    (coord_t'(X)),
      .node_y    (coord_t'(Y)),
      .net_in    (req_link),
      .net_out   (rsp_link),
      .axi       (axi),
      .lo_cap    (lo_cap),
      .hdr_err   (hdr_err),
      .hdr_err_vc(hdr_err_vc),
      .rsp_err   (rsp_err),
      .rsp_err_vc(rsp_err_vc)
  );

  initial begin
    hdr_events = 0;
    rsp_events = 0;
    bad_sent   = 0;
  end

  always @(posedge clk) begin
    if (!rst && hdr_err) hdr_events++;
    if (!rst && rsp_err) rsp_events++;
  end

  // ---------------------------------------------------------------------------------------------
  // Test settings (from +test=)
  // ---------------------------------------------------------------------------------------------
  string       test;
  int unsigned num_reqs;
  int unsigned rd_pct;
  int unsigned min_len;
  int unsigned max_len;
  int unsigned idle_pct;
  int unsigned ar_rdy_pct;
  int unsigned aw_rdy_pct;
  int unsigned w_rdy_pct;
  int unsigned r_gap_pct;
  int unsigned b_gap_pct;
  int unsigned crd_delay_max;
  int unsigned err_pct;
  int unsigned hi_pct;
  int unsigned hi_pct_2nd;  // high-class share of the second half of the requests
  int unsigned max_out;
  int unsigned src_nodes;
  int unsigned streams;
  bit          cap_dynamic;
  int unsigned cap_value;
  bit          interleave;
  bit          pair_ilv;  // the subordinate interleaves two reads beat by beat
  bit          measure_lat;
  bit          measure_tput;
  bit          measure_guard;
  bit          measure_rsp_bw;  // RREADY window and one response packet per read
  // Response credit loop of the bench: cycles from a response flit on the link to the next flit
  // on its credit, when the NI sends at once. 3 with no added delay (the credit is returned in
  // the next cycle); a loop of n adds n - 3 cycles to every credit (the routers' loop is 6).
  int unsigned rsp_loop;
  // Response lane tests
  int unsigned grp_min;  // the subordinate interleaves groups of grp_min..grp_max reads
  int unsigned grp_max;  // 0: off
  bit          esc_hold;  // escape VC credits held while an adaptive read packet is open
  bit          gap_set;  // a gap drawn from GapSet before every beat but the first
  bit          b_clean;  // R every other cycle, B only with no R beat within two cycles
  bit          pkt_model;  // every response flit checked against tgt_ni_rsp_lane_model
  int unsigned bad_pct;  // percent of drawn packets sent with a corrupted header (sink_bad)

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "smoke_basic";
    num_reqs       = 40;
    rd_pct         = 50;
    min_len        = 0;
    max_len        = 3;
    idle_pct       = 0;
    ar_rdy_pct     = 100;
    aw_rdy_pct     = 100;
    w_rdy_pct      = 100;
    r_gap_pct      = 0;
    b_gap_pct      = 0;
    crd_delay_max  = 0;
    err_pct        = 20;
    hi_pct         = 50;
    hi_pct_2nd     = 0;
    max_out        = 48;
    src_nodes      = 0;
    streams        = 4;
    cap_dynamic    = 1'b0;
    cap_value      = 0;
    interleave     = 1'b0;
    pair_ilv       = 1'b0;
    measure_lat    = 1'b0;
    measure_tput   = 1'b0;
    measure_guard  = 1'b0;
    measure_rsp_bw = 1'b0;
    rsp_loop       = 3;
    grp_min        = 2;
    grp_max        = 0;
    esc_hold       = 1'b0;
    gap_set        = 1'b0;
    b_clean        = 1'b0;
    pkt_model      = 1'b0;
    bad_pct        = 0;
    case (test)
      "smoke_basic": ;
      "sink_bad": begin
        // Random traffic with corrupted request packets among it: each is sunk (no AXI request,
        // no byte written, credits returned) and gives one HDR_TGT event; the good requests
        // complete as usual.
        num_reqs      = 300;
        max_len       = 7;
        idle_pct      = 20;
        r_gap_pct     = 20;
        b_gap_pct     = 20;
        crd_delay_max = 3;
        interleave    = 1'b1;
        bad_pct       = 15;
      end
      "smoke_random": begin
        num_reqs      = 600;
        max_len       = 15;
        idle_pct      = 20;
        ar_rdy_pct    = 70;
        aw_rdy_pct    = 70;
        w_rdy_pct     = 70;
        r_gap_pct     = 20;
        b_gap_pct     = 30;
        crd_delay_max = 6;
        interleave    = 1'b1;
        cap_dynamic   = 1'b1;
      end
      "smoke_chain": begin
        // Writes of few ordering streams: long AWID chains in the tracker, B in AWID order.
        num_reqs   = 400;
        rd_pct     = 20;
        src_nodes  = 1;
        streams    = 2;
        w_rdy_pct  = 60;
        b_gap_pct  = 50;
        interleave = 1'b1;
      end
      "smoke_full": begin
        // A slow subordinate. First half low class only: it fills the tracker up to the
        // reserved entries. Second half mixed: the high class takes the reserved entries.
        num_reqs   = 400;
        rd_pct     = 60;
        max_len    = 7;
        r_gap_pct  = 95;
        b_gap_pct  = 95;
        hi_pct     = 0;
        hi_pct_2nd = 40;
        max_out    = 150;
        interleave = 1'b1;
      end
      "smoke_reset": begin
        // The testbench top asserts reset in the middle of this traffic.
        num_reqs      = 600;
        max_len       = 15;
        idle_pct      = 10;
        r_gap_pct     = 20;
        b_gap_pct     = 20;
        crd_delay_max = 3;
        interleave    = 1'b1;
      end
      "smoke_lo_cap": begin
        num_reqs   = 300;
        rd_pct     = 70;
        max_len    = 7;
        r_gap_pct  = 60;
        b_gap_pct  = 60;
        hi_pct     = 30;
        cap_value  = 3;
        interleave = 1'b1;
      end
      "smoke_latency": begin
        num_reqs    = 2;
        max_len     = 0;
        max_out     = 1;
        err_pct     = 0;
        measure_lat = 1'b1;
      end
      "smoke_tput_rd": begin
        num_reqs     = 120;
        rd_pct       = 100;
        max_len      = 15;
        err_pct      = 0;
        measure_tput = 1'b1;
      end
      "smoke_tput_wr": begin
        num_reqs     = 120;
        rd_pct       = 0;
        max_len      = 15;
        err_pct      = 0;
        measure_tput = 1'b1;
      end
      "smoke_guard": begin
        num_reqs      = 400;
        rd_pct        = 100;
        max_len       = 0;
        err_pct       = 0;
        ar_rdy_pct    = 30;
        max_out       = 200;
        measure_guard = 1'b1;
      end
      "rsp_stream", "rsp_stream_loop6": begin
        // A zero-wait subordinate streams 16-beat read bursts back to back; the network side
        // takes every flit and returns each credit in the next cycle (rsp_stream) or on the
        // routers' 6-cycle loop (rsp_stream_loop6).
        if (test == "rsp_stream_loop6") rsp_loop = 6;
        num_reqs       = 160;
        rd_pct         = 100;
        min_len        = 15;
        max_len        = 15;
        err_pct        = 0;
        max_out        = 64;
        measure_rsp_bw = 1'b1;
      end
      "rsp_interleave", "rsp_interleave_loop6": begin
        // As rsp_stream and rsp_stream_loop6, with the subordinate interleaving two ARIDs beat
        // by beat.
        if (test == "rsp_interleave_loop6") rsp_loop = 6;
        num_reqs       = 160;
        rd_pct         = 100;
        min_len        = 15;
        max_len        = 15;
        err_pct        = 0;
        max_out        = 64;
        pair_ilv       = 1'b1;
        measure_rsp_bw = 1'b1;
      end
      "rsp_shared_vc": begin
        // The subordinate interleaves the beats of two or three ARIDs; the network side holds
        // every escape-VC (VC 2) credit while a read packet is open on the adaptive VC 3, as a
        // downstream router whose escape VC an adaptive packet took, waiting for the output VC
        // that this NI's adaptive packet holds. Credits on the routers' 5-cycle loop.
        num_reqs = 64;
        rd_pct   = 100;
        min_len  = 15;
        max_len  = 15;
        err_pct  = 0;
        max_out  = 32;
        grp_min  = 2;
        grp_max  = 3;
        esc_hold = 1'b1;
        rsp_loop = 5;
      end
      "rsp_hold_close": begin
        // One read at a time; before every beat but the first a gap of 3 to 16 idle cycles:
        // a packet ends where its lane has held only its last beat, header sent, for
        // RSP_HOLD_MAX cycles (a gap of RSP_HOLD_MAX or more), and only there.
        num_reqs  = 60;
        rd_pct    = 100;
        min_len   = 15;
        max_len   = 15;
        err_pct   = 0;
        max_out   = 8;
        gap_set   = 1'b1;
        pkt_model = 1'b1;
      end
      "rsp_third_id": begin
        // Groups of three reads, the next beat's ARID drawn among them: a beat of an ARID that
        // has no open lane while both lanes are open closes the lane that opened first.
        num_reqs  = 96;
        rd_pct    = 100;
        min_len   = 15;
        max_len   = 15;
        err_pct   = 0;
        max_out   = 32;
        grp_min   = 3;
        grp_max   = 3;
        pkt_model = 1'b1;
        rsp_loop  = 5;
      end
      "rsp_b_open": begin
        // Two reads interleaved, an R beat every other cycle, so both lanes stay open; each B
        // handed over in a window with both lanes open (b_clean): a B that waits while both
        // lanes are open closes the lane that opened first and takes its VC.
        num_reqs      = 160;
        rd_pct        = 60;
        min_len       = 15;
        max_len       = 15;
        err_pct       = 0;
        max_out       = 32;
        grp_min       = 2;
        grp_max       = 2;
        b_clean       = 1'b1;
        pkt_model     = 1'b1;
        rsp_loop      = 5;
        // Credits 0 to 2 cycles late: headers of the two lanes at times leave in the other order
        // than the lanes opened (last_vc follows the openings).
        crd_delay_max = 2;
      end
      default: begin
        $display("%s: unknown test %s", NAME, test);
        errors++;
      end
    endcase
    lo_cap = 8'(cap_value);
  end

  // ---------------------------------------------------------------------------------------------
  // Shared scoreboard state
  // ---------------------------------------------------------------------------------------------
  tgt_ni_req reqs[int];  // outstanding requests by id
  int by_addr[addr_t];  // address -> id
  int by_tag[int];  // {src node, tag} -> id
  int wr_order[int][$];  // {src node, stream} -> write ids in send order
  int unsigned generated;
  int unsigned rd_gen;  // reads generated
  int unsigned completed;
  int unsigned outstanding;
  longint cycle;

  function automatic int node_of(coord_t sx, coord_t sy);
    return int'(sy) * MESH_X + int'(sx);
  endfunction

  function automatic int tag_key(coord_t sx, coord_t sy, logic [5:0] t);
    return node_of(sx, sy) * 64 + int'(t);
  endfunction

  function automatic int stream_key(coord_t sx, coord_t sy, logic [3:0] st);
    return node_of(sx, sy) * 16 + int'(st);
  endfunction

  function automatic void fail(string msg);
    $display("%s ERROR @%0t: %s", NAME, $time, msg);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle       = 0;
    errors      = 0;
    generated   = 0;
    rd_gen      = 0;
    completed   = 0;
    outstanding = 0;
  end

  // ---------------------------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------------------------
  tb_flit_t    vcq        [2]   [$];
  int unsigned in_crd     [2];
  int unsigned tag_next   [int];
  int unsigned mesh_nodes;

  // Nodes of a MESH_X x MESH_X mesh other than this one can be sources.
  assign mesh_nodes = MESH_X * MESH_X;

  // Header corruptions of a sunk packet (bad): a flipped routing bit or hpar (routing parity
  // odd), a flipped address bit (tpar mismatch), another destination with both parities
  // consistent (the destination check).
  localparam int unsigned BadRouting = 1;
  localparam int unsigned BadTpar = 2;
  localparam int unsigned BadDst = 3;

  function automatic void push_packet(tgt_ni_req r, int unsigned bad = 0);
    req_hdr_t            h;
    logic        [127:0] hb;
    tb_flit_t            f;
    int unsigned         vc;
    vc            = r.hi ? 1 : 0;
    h             = '0;
    h.rt.pkt_type = r.is_write ? PKT_WR_REQ : PKT_RD_REQ;
    h.rt.vnet     = VNET_REQ;
    h.rt.qos      = r.qos;
    h.rt.route    = PORT_L;
    h.rt.dst_x    = coord_t'(X);
    h.rt.dst_y    = coord_t'(Y);
    h.rt.src_x    = r.src_x;
    h.rt.src_y    = r.src_y;
    h.txn.tag     = r.tag;
    h.txn.stream  = r.stream;
    h.addr        = r.addr;
    h.len         = PKT_LEN_W'(r.len);
    h.size        = r.size;
    h.burst       = r.burst;
    h.cache       = r.cache;
    h.prot        = r.prot;
    h.axqos       = r.axqos;
    // Header protection (error-protection document): tpar even over bits [127:24], hpar even
    // over the routing bits.
    if (bad == BadDst) h.rt.dst_x = coord_t'(X) ^ coord_t'(1);
    h.txn.tpar = ^h[HDR_W-1:ROUTE_HDR_W];
    h.rt.hpar  = ^h[ROUTE_HDR_W-2:0];
    hb         = h;
    if (bad == BadRouting) hb[$urandom_range(ROUTE_HDR_W-1)] ^= 1'b1;
    if (bad == BadTpar) hb[$urandom_range(79, 40)] ^= 1'b1;
    f.req_id     = (bad != 0) ? -1 : int'(r.id);
    f.side       = '0;
    f.first_beat = 1'b0;
    for (int i = 0; i < HdrFlits; i++) begin
      f.data     = FLIT_W'(hb >> (i * FLIT_W));
      f.deciding = (i == HdrFlits - 1);
      if (i == 0) begin
        f.ftype = (HdrFlits == 1 && !r.is_write) ? FLIT_HEAD_TAIL : FLIT_HEAD;
      end else begin
        f.ftype = r.is_write ? FLIT_BODY : FLIT_TAIL;
      end
      vcq[vc].push_back(f);
    end
    if (r.is_write) begin
      for (int b = 0; b <= int'(r.len); b++) begin
        f.data       = FLIT_W'(r.wdata[b]);
        f.side       = SideW'(r.wstrb[b]);
        f.ftype      = (b == int'(r.len)) ? FLIT_TAIL : FLIT_BODY;
        f.deciding   = 1'b0;
        f.first_beat = (b == 0);
        vcq[vc].push_back(f);
      end
    end
  endfunction

  // Draws one request with a free tag of a random source; returns 0 when no tag is free.
  function automatic bit make_request();
    tgt_ni_req       r;
    coord_t          sx;
    coord_t          sy;
    int              node;
    logic      [5:0] t;
    logic      [3:0] st;
    bit              found;
    bit              write;
    bit              high;
    // The class first: an ordering stream belongs to one class (lo streams 0 .. streams-1, hi
    // streams 8 ..), so it stays on one request VC, as the initiator NI pins it.
    if (measure_guard) begin
      // Keep both request VCs backlogged: refill the shorter queue.
      high = vcq[1].size() <= vcq[0].size();
    end else begin
      high = $urandom_range(99) <
          int'((hi_pct_2nd != 0 && generated >= num_reqs / 2) ? hi_pct_2nd : hi_pct);
    end
    // Keep each VC queue short so that the VCs interleave on the link.
    if (vcq[high].size() >= 40) return 1'b0;
    node = $urandom_range(((src_nodes != 0) ? src_nodes : mesh_nodes) - 1);
    sx   = coord_t'(node % MESH_X);
    sy   = coord_t'(node / MESH_X);
    if (!tag_next.exists(node)) tag_next[node] = 0;
    found = 1'b0;
    for (int k = 0; k < 64 && !found; k++) begin
      t = 6'(tag_next[node] + k);
      if (!by_tag.exists(tag_key(sx, sy, t))) begin
        found          = 1'b1;
        tag_next[node] = int'(t) + 1;
      end
    end
    if (!found) return 1'b0;
    st    = 4'((high ? 8 : 0) + $urandom_range(streams - 1));
    write = ($urandom_range(99) >= rd_pct);
    // The latency test sends one read, then one write.
    if (measure_lat) write = (generated == 1);
    r = new();
    r.randomize_req(generated, write, high, sx, sy, t, st, min_len, max_len, FLIT_W, err_pct);
    // A corrupted packet is sent and forgotten: it must reach neither the subordinate nor the
    // response link.
    if (bad_pct != 0 && $urandom_range(99) < bad_pct) begin
      push_packet(r, $urandom_range(BadDst, BadRouting));
      bad_sent++;
      return 1'b1;
    end
    reqs[int'(r.id)]           = r;
    by_addr[r.addr]            = int'(r.id);
    by_tag[tag_key(sx, sy, t)] = int'(r.id);
    if (write) wr_order[stream_key(sx, sy, st)].push_back(int'(r.id));
    push_packet(r);
    generated++;
    if (!write) rd_gen++;
    outstanding++;
    return 1'b1;
  endfunction

  // Generation: at most one request per cycle.
  always @(posedge clk) begin
    if (!rst && generated < num_reqs && outstanding < max_out) begin
      void'(make_request());
    end
  end

  // Reset under traffic: everything outstanding is dropped with the NI's state.
  int unsigned dropped;
  initial dropped = 0;

  always @(posedge clk) begin
    if (rst && outstanding != 0) begin
      $display("%s: reset drops %0d outstanding requests", NAME, outstanding);
      dropped += outstanding;
      outstanding = 0;
      reqs.delete();
      by_addr.delete();
      by_tag.delete();
      wr_order.delete();
      vcq[0].delete();
      vcq[1].delete();
    end
  end

  // Low-class cap changed at run time: the bound checker verifies each acceptance against it.
  always @(posedge clk) begin
    if (!rst && cap_dynamic && (cycle % 256) == 0) begin
      lo_cap <= 8'($urandom_range(4));
    end
  end

  // Link driver: one flit per cycle on a VC that holds a credit; credits come back on crd_*.
  always @(posedge clk) begin
    int       cands[$];
    int       v;
    tb_flit_t f;
    if (rst) begin
      in_crd[0] = VC_DEPTH;
      in_crd[1] = VC_DEPTH;
      req_link.valid <= 1'b0;
    end else begin
      if (req_link.crd_valid) begin
        if (req_link.crd_vc > VC_REQ_HIGH) fail("credit on a response VC at the request link");
        else in_crd[req_link.crd_vc]++;
        if (in_crd[req_link.crd_vc[0]] > VC_DEPTH) fail("more credits than VC_DEPTH returned");
      end
      cands.delete();
      for (int i = 0; i < 2; i++) begin
        if (vcq[i].size() != 0 && in_crd[i] != 0) cands.push_back(i);
      end
      if (cands.size() != 0 && $urandom_range(99) >= idle_pct) begin
        v = cands[$urandom_range(cands.size()-1)];
        f = vcq[v].pop_front();
        in_crd[v]--;
        req_link.valid <= 1'b1;
        req_link.vc    <= vc_t'(v);
        req_link.ftype <= f.ftype;
        req_link.data  <= f.data;
        req_link.side  <= f.side;
        if (f.deciding && reqs.exists(f.req_id)) reqs[f.req_id].t_hdr = $time;
        if (f.first_beat && reqs.exists(f.req_id)) reqs[f.req_id].t_w0 = $time;
      end else begin
        req_link.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI subordinate: AR and R
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int          req_id;
    int unsigned beat;
    int unsigned len;
    addr_t       addr;
    logic [2:0]  size;
    axi_resp_e   resp;
    bit          hi;
  } rd_state_t;

  // Response bandwidth window (measure_rsp_bw): the cycles from the first beat of read
  // BwWarmReads + 1 to the RLAST of the read BwWarmReads before the last, in the subordinate's
  // order (whole reads, after the first ones), each counted with RREADY, RVALID, the R handshake
  // and a response flit on the link.
  localparam int unsigned BwWarmReads = 16;
  localparam real RreadyMin = 0.90;  // the specification's floor (the header bounds it at 16/17)

  rd_state_t rd_act[int];  // by ARID
  int rd_ids[$];
  int r_cur;
  bit r_pend;
  int unsigned lo_at_sub;
  int unsigned ar_hi_cnt;
  bit ar_class_seq[$];  // class of each AR in issue order (1 = high)
  int unsigned ar_lo_cnt;
  longint t_first_ar;
  longint t_r_hs;
  int lat_ar;
  int lat_aw;
  int lat_r;
  int lat_b;
  int lat_w;
  longint t_b_hs;
  int pair_id[2];  // pair_ilv: the two reads interleaved
  bit pair_turn;
  int unsigned sub_rd_done;  // reads whose RLAST the NI took
  int unsigned r_hs_beats;  // R handshakes
  int unsigned r_id_changes;  // RID differs from the beat before
  int r_last_rid;
  longint bw_cyc;
  longint bw_rready;
  longint bw_rvalid;
  longint bw_beats;
  longint bw_flits;
  // Response lane tests
  localparam int unsigned RspHoldMax = 8;  // RSP_HOLD_MAX of the specification
  localparam int unsigned GapSet[9] = '{3, 4, 5, 6, 7, 8, 9, 11, 16};
  tgt_ni_rsp_lane_model lane_mdl;
  int grp_ids[$];  // grp_max: the reads of the current group
  int unsigned r_wait;  // idle cycles before the next R beat
  localparam int unsigned RspLaneBeats = 8;  // RSP_LANE_BEATS of the specification
  localparam int unsigned HiBurst = 4;  // HI_BURST of the specification
  // b_clean: a B that is ready arms the subordinate; while armed, and until the B is on the
  // link, R beats are only non-RLAST beats of the two open lanes' ARIDs, and after the B is
  // handed over none of the ARID whose lane it closes. The B is handed over once the lane model
  // shows both lanes open with their headers sent and no closing near (BArmCycles after arming
  // at the earliest), so that it reaches the B register with both lanes open. An arming that
  // finds no such window within BArmMax cycles is dropped for BBackoff cycles; a B that has
  // waited BGiveUp cycles goes anyway (the model decides it all the same).
  localparam int unsigned BArmCycles = 3;
  localparam int unsigned BArmMax = 16;
  localparam int unsigned BBackoff = 8;
  localparam int unsigned BGiveUp = 64;
  localparam int unsigned BHoldMargin = 2;  // hold count at most this when the B is handed over
  longint      last_r_hs;  // cycle of the last R handshake
  bit          b_avail;  // b_clean: a B is ready at the subordinate
  bit          b_pend;  // BVALID driven, not yet taken
  longint      b_wait_since;  // b_clean: cycle since which a B is ready
  bit          b_arm;
  longint      b_arm_since;
  longint      b_backoff_until;
  int          b_close_id;  // ARID of the lane that the B handed over closes, -1 for none
  int unsigned b_hs_cnt;  // b_clean: B handed over, and B flits seen on the link
  int unsigned b_flit_cnt;
  int unsigned rd_heads;  // read response heads seen on the link
  int unsigned rd_pkts;  // read packets completed (tails seen on the link)
  int unsigned gap_split;  // rsp_hold_close: gaps of RSP_HOLD_MAX or more
  int unsigned gap_cont;  // and below

  initial begin
    lane_mdl  = new(RspHoldMax, RspLaneBeats, VC_DEPTH, HiBurst);
    gap_split = 0;
    gap_cont  = 0;
  end

  initial begin
    lat_ar = -1;
    lat_aw = -1;
    lat_r  = -1;
    lat_b  = -1;
    lat_w  = -1;
  end

  task automatic check_ax(tgt_ni_req r, bit write, logic [IdW-1:0] id, addr_t a, logic [7:0] len,
                          logic [2:0] size, logic [1:0] burst, logic lock, logic [3:0] cache,
                          logic [2:0] prot, logic [3:0] qos);
    logic [IdW-1:0] exp_awid;
    if (r.is_write != write)
      fail($sformatf("%s for request %0d of the other direction", write ? "AW" : "AR", r.id));
    if (len != 8'(r.len) || size != r.size || burst != r.burst || lock != 1'b0 ||
        cache != r.cache || prot != r.prot || qos != r.axqos) begin
      fail($sformatf("%s fields of request %0d differ from its header", write ? "AW" : "AR", r.id));
    end
    if (write) begin
      exp_awid = {SrcIdW'(node_of(r.src_x, r.src_y)), r.stream};
      if (id != exp_awid) fail($sformatf("AWID %0h, expected %0h", id, exp_awid));
    end
    if (a != r.addr) fail("address mismatch");
  endtask

  // pair_ilv: the subordinate answers reads two at a time: once the two oldest active reads are
  // both there, it alternates their beats one by one until both are done. The last read of the
  // test goes alone when no second one will come. Returns 0 when no beat can go.
  function automatic bit pair_pick();
    if (!rd_act.exists(pair_id[0]) && !rd_act.exists(pair_id[1])) begin
      if (rd_ids.size() >= 2) begin
        pair_id[0] = rd_ids[0];
        pair_id[1] = rd_ids[1];
      end else if (generated == num_reqs && outstanding == 1) begin
        pair_id[0] = rd_ids[0];
        pair_id[1] = -1;
      end else begin
        return 1'b0;
      end
      pair_turn = 1'b0;
    end
    if (!rd_act.exists(pair_id[pair_turn])) pair_turn = !pair_turn;
    r_cur     = pair_id[pair_turn];
    pair_turn = !pair_turn;
    return 1'b1;
  endfunction

  // grp_max: the subordinate answers groups of grp_min..grp_max of the oldest active reads and
  // draws each beat's ARID among the active members of the group, another one than the last
  // beat's where it can, until all are done. The last reads of the test form a smaller group.
  function automatic bit b_restrict();
    return b_clean && (b_arm || b_pend || b_flit_cnt != b_hs_cnt);
  endfunction

  function automatic bit grp_pick();
    int n;
    int c [$];
    for (int k = grp_ids.size() - 1; k >= 0; k--) begin
      if (!rd_act.exists(grp_ids[k])) grp_ids.delete(k);
    end
    if (grp_ids.size() == 0) begin
      n = $urandom_range(grp_max, grp_min);
      if (rd_ids.size() < n && !(generated == num_reqs && sub_rd_done + rd_ids.size() == rd_gen))
        return 1'b0;
      for (int k = 0; k < n && k < rd_ids.size(); k++) grp_ids.push_back(rd_ids[k]);
      if (grp_ids.size() == 0) return 1'b0;
    end
    foreach (grp_ids[k]) begin
      if (!b_restrict() || (lane_mdl.is_open(
              grp_ids[k]
          ) && grp_ids[k] != b_close_id && rd_act[grp_ids[k]].beat != rd_act[grp_ids[k]].len))
        c.push_back(grp_ids[k]);
    end
    if (c.size() == 0) return 1'b0;
    if (c.size() > 1) begin
      for (int k = c.size() - 1; k >= 0; k--) if (c[k] == r_last_rid) c.delete(k);
    end
    r_cur = c[$urandom_range(c.size()-1)];
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    tgt_ni_req r;
    rd_state_t s;
    int        pick;
    int        idx      [$];
    bit        go;
    string     dbg_name;
    if (rst) begin
      axi.arready <= 1'b0;
      axi.rvalid  <= 1'b0;
      grp_ids.delete();
      lane_mdl.reset();
      // +lane_dbg=<server|edge> +lane_dbg_from=<cycle> +lane_dbg_to=<cycle>: the model's trace
      if ($value$plusargs("lane_dbg=%s", dbg_name)) lane_mdl.dbg = dbg_name == NAME;
      if (!$value$plusargs("lane_dbg_from=%d", lane_mdl.dbg_from)) lane_mdl.dbg_from = 0;
      if (!$value$plusargs("lane_dbg_to=%d", lane_mdl.dbg_to)) lane_mdl.dbg_to = 64'h7fff_ffff_ffff;
      r_wait          = 0;
      last_r_hs       = 0;
      b_hs_cnt        = 0;
      b_flit_cnt      = 0;
      b_wait_since    = 0;
      b_arm           = 1'b0;
      b_arm_since     = 0;
      b_backoff_until = 0;
      b_close_id      = -1;
      pair_id         = '{-1, -1};
      pair_turn       = 1'b0;
      sub_rd_done     = 0;
      r_hs_beats      = 0;
      r_id_changes    = 0;
      r_last_rid      = -1;
      bw_cyc          = 0;
      bw_rready       = 0;
      bw_rvalid       = 0;
      bw_beats        = 0;
      bw_flits        = 0;
      r_pend          = 1'b0;
      r_cur           = -1;
      lo_at_sub       = 0;
      ar_hi_cnt       = 0;
      ar_lo_cnt       = 0;
      rd_act.delete();
      rd_ids.delete();
    end else begin
      // The cycle that has just ended, before its RLAST handshake is counted.
      if (measure_rsp_bw && sub_rd_done >= BwWarmReads && sub_rd_done + BwWarmReads < num_reqs)
      begin
        bw_cyc++;
        if (axi.rready) bw_rready++;
        if (axi.rvalid) bw_rvalid++;
        if (axi.rvalid && axi.rready) bw_beats++;
        if (rsp_link.valid) bw_flits++;
      end
      // AR handshake of the previous cycle
      if (axi.arvalid && axi.arready) begin
        if (!by_addr.exists(axi.araddr)) begin
          fail($sformatf("AR to unknown address %0h", axi.araddr));
        end else begin
          r = reqs[by_addr[axi.araddr]];
          check_ax(r, 1'b0, axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arlock,
                   axi.arcache, axi.arprot, axi.arqos);
          if (rd_act.exists(int'(axi.arid))) fail($sformatf("ARID %0d reused", axi.arid));
          if (int'(axi.arid) >= TRK_ENTRIES) fail("ARID beyond the tracker");
          s.req_id               = int'(r.id);
          s.beat                 = 0;
          s.len                  = r.len;
          s.addr                 = r.addr;
          s.size                 = r.size;
          s.resp                 = r.exp_resp;
          s.hi                   = r.hi;
          rd_act[int'(axi.arid)] = s;
          rd_ids.push_back(int'(axi.arid));
          if (r.hi) ar_hi_cnt++;
          else ar_lo_cnt++;
          ar_class_seq.push_back(r.hi);
          if (!r.hi) begin
            lo_at_sub++;
          end
          if (measure_lat && lat_ar < 0) lat_ar = int'(($time - Period - r.t_hdr) / Period);
        end
      end
      // R handshake of the previous cycle
      if (r_pend && axi.rready) begin
        r_pend = 1'b0;
        s      = rd_act[r_cur];
        if (measure_lat && lat_r < 0) t_r_hs = $time - Period;
        if (r_hs_beats != 0 && r_cur != r_last_rid) r_id_changes++;
        if (pkt_model && reqs.exists(s.req_id)) begin
          if (gap_set && s.beat != 0) begin
            if (cycle - last_r_hs - 1 >= RspHoldMax) gap_split++;
            else gap_cont++;
          end
          lane_mdl.r_hs(cycle, r_cur, s.req_id, s.beat, s.beat == s.len, reqs[s.req_id].qos);
        end
        last_r_hs = cycle;
        if (gap_set) r_wait = GapSet[$urandom_range(8)];
        if (b_clean) r_wait = 1;
        r_last_rid = r_cur;
        r_hs_beats++;
        s.beat++;
        if (s.beat > s.len) begin
          sub_rd_done++;
          rd_act.delete(r_cur);
          idx = rd_ids.find_first_index(x) with (x == r_cur);
          rd_ids.delete(idx[0]);
          if (!s.hi) lo_at_sub--;
        end else begin
          rd_act[r_cur] = s;
        end
      end
      // Next R beat: continue the current burst, or with interleaving any active read.
      go = 1'b0;
      if (!r_pend && r_wait != 0) begin
        r_wait--;
      end else if (!r_pend && rd_ids.size() != 0 && $urandom_range(99) >= r_gap_pct) begin
        go = 1'b1;
        if (pair_ilv) begin
          go = pair_pick();
        end else if (grp_max != 0) begin
          go = grp_pick();
        end else if (interleave || !rd_act.exists(r_cur)) begin
          pick  = interleave ? $urandom_range(rd_ids.size() - 1) : 0;
          r_cur = rd_ids[pick];
        end
      end
      if (go) begin
        s      = rd_act[r_cur];
        r_pend = 1'b1;
        axi.rvalid <= 1'b1;
        axi.rid    <= IdW'(r_cur);
        axi.rdata  <= FLIT_W'(beat_pattern(s.addr + addr_t'(s.beat << s.size)));
        axi.rresp  <= s.resp;
        axi.rlast  <= (s.beat == s.len);
      end else if (!r_pend) begin
        axi.rvalid <= 1'b0;
      end
      axi.arready <= ($urandom_range(99) < ar_rdy_pct);
    end
  end

  // Low-class cap at the subordinate: low-class reads and writes outstanding there.
  int unsigned lo_wr_at_sub;
  int unsigned wr_at_sub;
  int unsigned sub_peak;
  int unsigned lo_peak;
  bit          trk_full_seen;
  always @(posedge clk) begin
    if (rst) begin
      sub_peak      <= 0;
      lo_peak       <= 0;
      trk_full_seen <= 1'b0;
    end else begin
      if (u_dut.u_trk.free_cnt_q == '0) trk_full_seen <= 1'b1;
      if (rd_act.size() + wr_at_sub > sub_peak) sub_peak <= rd_act.size() + wr_at_sub;
      if (lo_at_sub + lo_wr_at_sub > lo_peak) lo_peak <= lo_at_sub + lo_wr_at_sub;
    end
    if (!rst && cap_value != 0 && (lo_at_sub + lo_wr_at_sub) > cap_value) begin
      fail($sformatf(
           "%0d low-class requests outstanding at the subordinate, cap %0d",
           lo_at_sub + lo_wr_at_sub,
           cap_value
           ));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI subordinate: AW, W and B
  // ---------------------------------------------------------------------------------------------
  int aw_q[$];  // ids of AWs handshaken, W not complete
  int unsigned w_beat;
  int b_q[int][$];  // AWID -> ids with W complete, in AW order
  int b_cur_id;

  always @(posedge clk) begin
    tgt_ni_req r;
    int        awids[$];
    int        pick;
    if (rst) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      w_beat       = 0;
      b_pend       = 1'b0;
      lo_wr_at_sub = 0;
      wr_at_sub    = 0;
      aw_q.delete();
      b_q.delete();
    end else begin
      // W first: a W beat in the cycle of its own AW handshake finds no AW (W before AW).
      if (axi.wvalid && axi.wready) begin
        if (aw_q.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          r = reqs[aw_q[0]];
          if (measure_lat && lat_w < 0) lat_w = int'(($time - Period - r.t_w0) / Period);
          if (FLIT_W'(r.wdata[w_beat]) != axi.wdata || SideW'(r.wstrb[w_beat]) != axi.wstrb) begin
            fail($sformatf("W beat %0d of request %0d: data or strobes differ", w_beat, r.id));
          end
          if (axi.wlast != (w_beat == r.len)) fail($sformatf("WLAST wrong at beat %0d", w_beat));
          if (w_beat == r.len) begin
            b_q[int'({SrcIdW'(node_of(r.src_x, r.src_y)), r.stream})].push_back(int'(r.id));
            void'(aw_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (axi.awvalid && axi.awready) begin
        if (!by_addr.exists(axi.awaddr)) begin
          fail($sformatf("AW to unknown address %0h", axi.awaddr));
        end else begin
          r = reqs[by_addr[axi.awaddr]];
          check_ax(r, 1'b1, axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awlock,
                   axi.awcache, axi.awprot, axi.awqos);
          aw_q.push_back(int'(r.id));
          wr_at_sub++;
          if (!r.hi) lo_wr_at_sub++;
          if (measure_lat && lat_aw < 0) lat_aw = int'(($time - Period - r.t_hdr) / Period);
        end
      end
      // B handshake of the previous cycle
      if (b_pend && axi.bready) begin
        b_pend = 1'b0;
        if (pkt_model) lane_mdl.b_hs(cycle);
        if (measure_lat) t_b_hs = $time - Period;
        wr_at_sub--;
        if (!reqs[b_cur_id].hi) lo_wr_at_sub--;
      end
      if (!b_pend && $urandom_range(99) >= b_gap_pct) begin
        awids.delete();
        foreach (b_q[k]) begin
          if (b_q[k].size() != 0) awids.push_back(k);
        end
        if (awids.size() != 0 && !b_avail) b_wait_since = cycle;
        b_avail = (awids.size() != 0);
        // b_clean: one B on its way at a time; arm, then hand over in a window (see above).
        if (b_clean && awids.size() != 0) begin
          bit hand;
          hand = 1'b0;
          if (b_flit_cnt != b_hs_cnt) begin
            hand = 1'b0;
          end else if (cycle - b_wait_since >= BGiveUp) begin
            hand = 1'b1;
          end else if (!b_arm) begin
            if (cycle >= b_backoff_until && lane_mdl.both_open()) begin
              b_arm       = 1'b1;
              b_arm_since = cycle;
              b_close_id  = -1;
            end
          end else if (cycle - b_arm_since >= BArmCycles && lane_mdl.b_window_ok(BHoldMargin)) begin
            hand = 1'b1;
          end else if (cycle - b_arm_since >= BArmMax) begin
            b_arm           = 1'b0;
            b_backoff_until = cycle + BBackoff;
          end
          if (hand) begin
            b_close_id = lane_mdl.older_open_id();
            b_arm      = 1'b0;
            b_avail    = 1'b0;
            b_hs_cnt++;
          end else begin
            awids.delete();
          end
        end
        if (awids.size() != 0) begin
          pick     = awids[$urandom_range(awids.size()-1)];
          b_cur_id = b_q[pick].pop_front();
          r        = reqs[b_cur_id];
          b_pend   = 1'b1;
          axi.bvalid <= 1'b1;
          axi.bid    <= IdW'(pick);
          axi.bresp  <= r.exp_resp;
        end else begin
          axi.bvalid <= 1'b0;
        end
      end else if (!b_pend) begin
        axi.bvalid <= 1'b0;
      end
      axi.awready <= ($urandom_range(99) < aw_rdy_pct);
      axi.wready  <= ($urandom_range(99) < w_rdy_pct);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response checker and credit return
  // ---------------------------------------------------------------------------------------------
  bit rx_open[4];
  int rx_req[4];
  int unsigned rx_beat[4];
  int unsigned rx_pkt_beats[4];
  int unsigned rx_flits[4];  // flits of the open packet
  int unsigned rx_ofs[4];  // its header's beat offset
  int unsigned rx_open_max;  // most packets open at once
  int unsigned out_cnt[4];
  longint crd_due[$];
  int crd_vc_q[$];
  int unsigned rsp_flits;
  int unsigned r_data_flits;
  longint t_first_rsp;
  longint t_last_rsp;
  // esc_hold: an episode runs from a read head on VC 3 to its tail; no VC 2 credit meanwhile.
  bit ep_on;
  longint ep_start;
  int unsigned ep_count;
  longint ep_max;
  int unsigned ep_vc2_open;  // episodes that began with a read packet open on VC 2

  function automatic void complete(tgt_ni_req r);
    if (r.is_write) begin
      int k;
      k = stream_key(r.src_x, r.src_y, r.stream);
      if (wr_order[k].size() == 0 || wr_order[k][0] != int'(r.id)) begin
        fail($sformatf("B of request %0d out of order in its stream", r.id));
      end else begin
        void'(wr_order[k].pop_front());
      end
    end
    by_tag.delete(tag_key(r.src_x, r.src_y, r.tag));
    by_addr.delete(r.addr);
    reqs.delete(int'(r.id));
    completed++;
    outstanding--;
  endfunction

  // measure_rsp_bw: every read of at most MAX_PKT_BEATS beats comes back as one packet, also
  // when the subordinate interleaves two IDs: a header with beat offset 0, then its len + 1
  // beats, the tail flit on the last (len + 2 flits). Called at the packet's tail. The first
  // eight wrong packets are printed, all are counted as errors.
  int unsigned pkt_errs;
  initial begin
    pkt_errs    = 0;
    ep_count    = 0;
    ep_max      = 0;
    ep_vc2_open = 0;
  end

  function automatic void check_one_packet(tgt_ni_req r, int vc);
    if (rx_ofs[vc] != 0 || rx_pkt_beats[vc] != r.len + 1 || rx_flits[vc] != r.len + 2) begin
      pkt_errs++;
      if (pkt_errs > 8) begin
        errors++;
        return;
      end
      fail($sformatf(
           {
             "read %0d of %0d beats: response packet on VC %0d of %0d flits, %0d beats from ",
             "offset %0d; expected one packet of %0d flits, %0d beats from offset 0"
           },
           r.id,
           r.len + 1,
           vc,
           rx_flits[vc],
           rx_pkt_beats[vc],
           rx_ofs[vc],
           r.len + 2,
           r.len + 1
           ));
    end
  endfunction

  task automatic check_rsp_hdr(rsp_hdr_t h, tgt_ni_req r);
    if (h.rt.vnet != VNET_RSP || h.rt.qos != r.qos || h.rt.src_x != coord_t'(X) ||
        h.rt.src_y != coord_t'(Y) || h.rt.route != xy_route(
            coord_t'(X), coord_t'(Y), r.src_x, r.src_y
        ) || h.rt.mcast || (^h[ROUTE_HDR_W-1:0]) || (^h[RSP_HDR_USED_W-1:ROUTE_HDR_W]) ||
            h.txn.stream != r.stream || h.txn.rsvd != '0 || h.rsvd != '0) begin
      fail($sformatf("response header fields of request %0d wrong: %p", r.id, h));
    end
  endtask

  always @(posedge clk) begin
    rsp_hdr_t                    h;
    tgt_ni_req                   r;
    int                          vc;
    int                          key;
    addr_t                       a;
    int                          idx    [$];
    tgt_ni_rsp_lane_model::obs_e m_kind;
    int                          m_req;
    int unsigned                 m_beat;
    if (rst) begin
      ep_on = 1'b0;
      rsp_link.crd_valid <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        rx_open[i] = 1'b0;
        out_cnt[i] = 0;
      end
      crd_due.delete();
      crd_vc_q.delete();
      rsp_flits    = 0;
      r_data_flits = 0;
      rx_open_max  = 0;
      rd_pkts      = 0;
      rd_heads     = 0;
    end else begin
      // The credit returned in this cycle (driven at the edge before).
      if (pkt_model && rsp_link.crd_valid) lane_mdl.credit(cycle, int'(rsp_link.crd_vc));
      if (rsp_link.valid) begin
        vc = int'(rsp_link.vc);
        // What the lane model gets of the flit: a flit of no known read unless decoded below.
        m_kind = flit_is_head(rsp_link.ftype) ? tgt_ni_rsp_lane_model::OBS_HEAD : flit_is_tail(
            rsp_link.ftype) ? tgt_ni_rsp_lane_model::OBS_TAIL : tgt_ni_rsp_lane_model::OBS_BODY;
        m_req = -1;
        m_beat = 0;
        if (vc < 2) fail("response on a request VC");
        if (out_cnt[vc] >= VC_DEPTH) fail($sformatf("flit on VC %0d without a credit", vc));
        out_cnt[vc]++;
        crd_due.push_back(cycle + longint'(rsp_loop - 3) + longint'($urandom_range(crd_delay_max)));
        crd_vc_q.push_back(vc);
        if (rsp_flits == 0) t_first_rsp = $time;
        t_last_rsp = $time;
        rsp_flits++;
        if (flit_is_head(rsp_link.ftype)) begin
          if (rx_open[vc]) fail($sformatf("head flit inside an open packet on VC %0d", vc));
          h   = rsp_hdr_t'(HDR_W'(rsp_link.data[RSP_HDR_USED_W-1:0]));
          key = tag_key(h.rt.dst_x, h.rt.dst_y, h.txn.tag);
          if ((rsp_link.data >> RSP_HDR_USED_W) != '0) begin
            fail("upper payload of a response header not zero");
          end
          if (!by_tag.exists(key)) begin
            fail($sformatf(
                 "response for unknown tag %0d of node (%0d,%0d)", h.txn.tag, h.rt.dst_x, h.rt.dst_y
                 ));
          end else begin
            r = reqs[by_tag[key]];
            check_rsp_hdr(h, r);
            if (measure_lat && lat_r < 0 && !r.is_write) begin
              lat_r = int'(($time - Period - t_r_hs) / Period);
            end
            if (r.is_write) begin
              if (h.rt.pkt_type != PKT_WR_RSP || rsp_link.ftype != FLIT_HEAD_TAIL) begin
                fail("write response is not a one-flit PKT_WR_RSP");
              end
              if (measure_lat && lat_b < 0) lat_b = int'(($time - Period - t_b_hs) / Period);
              b_flit_cnt++;
              m_kind = tgt_ni_rsp_lane_model::OBS_B;
              m_req  = int'(r.id);
              if (h.resp != r.exp_resp)
                fail($sformatf("B resp %0d, expected %0d", h.resp, r.exp_resp));
              complete(r);
            end else begin
              if (h.rt.pkt_type != PKT_RD_RSP || rsp_link.ftype != FLIT_HEAD) begin
                fail("read response does not start with a PKT_RD_RSP head flit");
              end
              if (esc_hold && vc == int'(VC_RSP_ADAPTIVE) && !ep_on) begin
                ep_on    = 1'b1;
                ep_start = cycle;
                ep_count++;
                if (rx_open[VC_RSP_ESCAPE]) ep_vc2_open++;
              end
              rd_heads++;
              m_req            = int'(r.id);
              m_beat           = h.beat_ofs;
              rx_open[vc]      = 1'b1;
              rx_req[vc]       = int'(r.id);
              rx_beat[vc]      = h.beat_ofs;
              rx_pkt_beats[vc] = 0;
              rx_flits[vc]     = 1;
              rx_ofs[vc]       = h.beat_ofs;
            end
          end
        end else begin
          if (!rx_open[vc] || !reqs.exists(rx_req[vc])) begin
            fail($sformatf("data flit without an open packet on VC %0d", vc));
          end else begin
            r      = reqs[rx_req[vc]];
            a      = r.beat_addr(rx_beat[vc]);
            m_req  = int'(r.id);
            m_beat = rx_beat[vc];
            if (rx_beat[vc] > r.len) fail("read beat beyond the burst");
            else if (r.beats_seen[rx_beat[vc]]) fail("read beat returned twice");
            if (rsp_link.data != FLIT_W'(beat_pattern(a))) begin
              fail($sformatf("read data of request %0d beat %0d wrong", r.id, rx_beat[vc]));
            end
            if (rsp_link.side != SideW'(r.exp_resp)) begin
              fail($sformatf("RRESP sideband %0h, expected %0h", rsp_link.side, r.exp_resp));
            end
            r.beats_seen[rx_beat[vc]] = 1'b1;
            rx_beat[vc]++;
            rx_pkt_beats[vc]++;
            rx_flits[vc]++;
            r_data_flits++;
            if (flit_is_tail(rsp_link.ftype)) begin
              rx_open[vc] = 1'b0;
              if (ep_on && vc == int'(VC_RSP_ADAPTIVE)) begin
                ep_on = 1'b0;
                if (cycle - ep_start > ep_max) ep_max = cycle - ep_start;
              end
              rd_pkts++;
              if (measure_rsp_bw) check_one_packet(r, vc);
              if (r.beats_seen == 16'((32'h1 << (r.len + 1)) - 1)) complete(r);
            end
          end
        end
      end
      if (rsp_link.valid && pkt_model && vc >= 2) lane_mdl.link(cycle, vc, m_kind, m_req, m_beat);
      if (rsp_link.valid) begin
        int unsigned n_open;
        n_open = 0;
        for (int i = 2; i < 4; i++) n_open += rx_open[i];
        if (n_open > rx_open_max) rx_open_max = n_open;
      end
      // Credit return: at most one per cycle, after its random delay; in an esc_hold episode the
      // oldest due credit of another VC than VC 2.
      idx.delete();
      foreach (crd_due[k]) begin
        if (idx.size() == 0 && crd_due[k] <= cycle && !(ep_on && crd_vc_q[k] == VC_RSP_ESCAPE))
          idx.push_back(k);
      end
      if (idx.size() != 0) begin
        crd_due.delete(idx[0]);
        vc = crd_vc_q[idx[0]];
        crd_vc_q.delete(idx[0]);
        out_cnt[vc]--;
        rsp_link.crd_valid <= 1'b1;
        rsp_link.crd_vc    <= vc_t'(vc);
      end else begin
        rsp_link.crd_valid <= 1'b0;
      end
    end
  end

  int unsigned mdl_msgs;  // findings of the lane model (the first eight printed)
  initial mdl_msgs = 0;

  // Lane model: at the falling edge every input of the cycle before the last edge has been given
  // (the flit on net_out in that cycle went out of the NI one cycle earlier), so the model runs
  // the NI cycle two before the edge's count. Its findings are the checker's errors.
  always @(negedge clk) begin
    if (!rst && pkt_model) begin
      lane_mdl.step(cycle - 2);
      while (lane_mdl.msgs.size() != 0) begin
        mdl_msgs++;
        if (mdl_msgs <= 8) fail(lane_mdl.msgs.pop_front());
        else begin
          void'(lane_mdl.msgs.pop_front());
          errors++;
        end
      end
      while (lane_mdl.notes.size() != 0) $display("%s %s", NAME, lane_mdl.notes.pop_front());
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Throughput windows
  // ---------------------------------------------------------------------------------------------
  longint      w_first;
  longint      w_last;
  int unsigned w_beats;
  longint      ar_first;
  longint      ar_last;
  int unsigned ar_cnt;

  always @(posedge clk) begin
    if (rst) begin
      w_beats = 0;
      ar_cnt  = 0;
    end else begin
      if (axi.wvalid && axi.wready) begin
        if (w_beats == 0) w_first = $time;
        w_last = $time;
        w_beats++;
      end
      if (axi.arvalid && axi.arready) begin
        if (ar_cnt == 0) ar_first = $time;
        ar_last = $time;
        ar_cnt++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------
  initial begin
    done = 1'b0;
    @(negedge rst);
    wait (generated == num_reqs && completed + dropped == num_reqs);
    repeat (50) @(posedge clk);
    if (reqs.size() != 0) fail("requests left outstanding");
    if (hdr_events != bad_sent || rsp_events != 0) begin
      fail($sformatf(
           "%0d HDR_TGT events and %0d of a response VC, %0d corrupted packets sent",
           hdr_events,
           rsp_events,
           bad_sent
           ));
    end
    $display("%s: %0d corrupted request packets sunk, %0d HDR_TGT events", NAME, bad_sent,
             hdr_events);
    $display(
        "%s: %0d requests completed, %0d response flits, %0d R data flits, %0d W beats, %0d errors",
        NAME, completed, rsp_flits, r_data_flits, w_beats, errors);
    $display("MEASURE %s peak requests outstanding at the subordinate=%0d (tracker %0d)", NAME,
             sub_peak, TRK_ENTRIES);
    $display("MEASURE %s peak low-class requests outstanding at the subordinate=%0d", NAME,
             lo_peak);
    // Coverage only (not an expected value): the tracker's free count reached zero.
    if (test == "smoke_full" && !trk_full_seen) fail("the tracker never filled");
    // The low class never takes the entries reserved for the high class; smoke_full reaches
    // that limit.
    if (lo_peak > TRK_ENTRIES - HI_RESERVED) fail("low class used reserved tracker entries");
    if (test == "smoke_full" && lo_peak != TRK_ENTRIES - HI_RESERVED) begin
      fail("the low class never reached its tracker limit");
    end
    if (cap_value != 0) begin
      $display("MEASURE %s low-class cap %0d, peak low-class at the subordinate %0d", NAME,
               cap_value, lo_peak);
    end
    if (measure_lat) begin
      $display("MEASURE %s latency head_flit_to_arvalid=%0d head_flit_to_awvalid=%0d cycles", NAME,
               lat_ar, lat_aw);
      $display("MEASURE %s latency r_beat_to_head_flit=%0d cycles", NAME, lat_r);
      $display("MEASURE %s latency w_flit_to_wvalid=%0d b_handshake_to_b_flit=%0d cycles", NAME,
               lat_w, lat_b);
      if (lat_ar != 2) fail("AR latency not 2 cycles");
      if (lat_aw != 2) fail("AW latency not 2 cycles");
      if (lat_r != 2) fail("R-to-head-flit latency not 2 cycles");
    end
    if (measure_tput && rd_pct == 100) begin
      $display("MEASURE %s reads: response flits per cycle=%0.3f (%0d flits)", NAME,
               real'(rsp_flits) * Period / real'(t_last_rsp - t_first_rsp + Period), rsp_flits);
    end
    if (measure_tput && rd_pct == 0) begin
      $display("MEASURE %s writes: W beats per cycle=%0.3f (%0d beats)", NAME,
               real'(w_beats) * Period / real'(w_last - w_first + Period), w_beats);
    end
    if (measure_rsp_bw) begin
      real rdy;
      rdy = (bw_cyc == 0) ? 0.0 : real'(bw_rready) / real'(bw_cyc);
      $display(
          "MEASURE %s %s: RREADY high on %0.3f of %0d cycles, credit loop %0d (floor %0.2f, %s)",
          NAME, test, rdy, bw_cyc, rsp_loop, RreadyMin, "bound 16/17 = 0.941");
      $display("MEASURE %s %s: R beats per cycle %0.3f, response flits per cycle %0.3f", NAME,
               test, (bw_cyc == 0) ? 0.0 : real'(bw_beats) / real'(bw_cyc),
               (bw_cyc == 0) ? 0.0 : real'(bw_flits) / real'(bw_cyc));
      $display("MEASURE %s %s: %0d read response packets for %0d reads, at most %0d open at once",
               NAME, test, rd_pkts, completed, rx_open_max);
      $display("MEASURE %s %s: %0d R beats, %0d RID changes between consecutive beats", NAME, test,
               r_hs_beats, r_id_changes);
      if (pkt_errs != 0) $display("%s: %0d response packets of the wrong shape", NAME, pkt_errs);
      // The measurement holds only while the subordinate always offers a beat.
      if (bw_cyc < 1000) fail($sformatf("bandwidth window of %0d cycles too short", bw_cyc));
      if (bw_rvalid != bw_cyc) begin
        fail($sformatf("subordinate offered R on %0d of %0d window cycles", bw_rvalid, bw_cyc));
      end
      // The specification's target holds while each response VC's credit loop is at most
      // 2 x VC_DEPTH cycles; on a longer loop it states no floor (the network bounds R).
      if (rsp_loop <= 2 * VC_DEPTH) begin
        if (rdy < RreadyMin) begin
          fail($sformatf("RREADY high on %0.3f of the cycles, below %0.2f", rdy, RreadyMin));
        end
      end else begin
        $display("%s %s: credit loop %0d cycles above 2 x VC_DEPTH = %0d: no RREADY floor", NAME,
                 test, rsp_loop, 2 * VC_DEPTH);
      end
      if (rd_pkts != completed) begin
        fail($sformatf("%0d read response packets for %0d reads", rd_pkts, completed));
      end
      // The stimulus: in pair_ilv every beat but the last of each pair changes RID.
      if (pair_ilv && r_id_changes * 10 < r_hs_beats * 9) begin
        fail("the subordinate did not interleave the two reads beat by beat");
      end
    end
    if (pkt_model || esc_hold) begin
      $display("MEASURE %s %s: %0d reads, %0d read response packets, %0d R beats, %0d %s", NAME,
               test, rd_gen, rd_pkts, r_hs_beats, r_id_changes, "RID changes between beats");
    end
    if (esc_hold) begin
      $display("MEASURE %s %s: %0d escape-VC hold episodes (%0d with a VC 2 read packet open), %s",
               NAME, test, ep_count, ep_vc2_open, $sformatf("longest %0d cycles", ep_max));
      // The stimulus: episodes with both lanes in use, and the subordinate interleaving.
      if (ep_vc2_open < 10) fail("fewer than 10 hold episodes with a VC 2 read packet open");
      if (r_id_changes * 2 < r_hs_beats) fail("the subordinate did not interleave the reads");
    end
    if (pkt_model) begin
      $display(
          "MEASURE %s %s: lane model %0d beats, %0d start a packet, %0d continue one, %s", NAME,
          test, lane_mdl.n_beats, lane_mdl.n_new, lane_mdl.n_cont,
          $sformatf(
              "%0d undecided; closings: %0d RLAST, %0d hold time, %0d for a third ARID or a B %s",
              lane_mdl.n_either, lane_mdl.n_close_last, lane_mdl.n_close_hold, lane_mdl.n_close3,
              $sformatf("(%0d by a B)", lane_mdl.n_close3_b)));
      $display("MEASURE %s %s: lane model %0d findings (%0d %s), %0d %s, %0d %s", NAME, test,
               lane_mdl.n_err, lane_mdl.n_vc_err, "new packets on the other VC",
               lane_mdl.n_arb_checked, "cycles with both lanes able to send, checked to alternate",
               lane_mdl.n_vc_order, "choices between idle lanes after headers left out of order");
      if (rd_pkts < lane_mdl.n_new || rd_pkts > lane_mdl.n_new + lane_mdl.n_either) begin
        fail($sformatf(
             "%0d read response packets, the lane rules give %0d to %0d",
             rd_pkts,
             lane_mdl.n_new,
             lane_mdl.n_new + lane_mdl.n_either
             ));
      end
      // The stimulus must leave the model certain on nearly every beat.
      if (lane_mdl.n_either * 10 > lane_mdl.n_beats) begin
        fail($sformatf("lane model unsure on %0d of %0d beats", lane_mdl.n_either, lane_mdl.n_beats
             ));
      end
      if (gap_set) begin
        $display("MEASURE %s %s: %0d gaps of at least RSP_HOLD_MAX = %0d cycles, %0d shorter",
                 NAME, test, gap_split, RspHoldMax, gap_cont);
        if (gap_split < 20 || gap_cont < 20) fail("too few gaps on either side of the bound");
      end
      if (grp_min == 3 && lane_mdl.n_close3 < 50) fail("fewer than 50 closings for a third ARID");
      if (b_clean && lane_mdl.n_close3_b < 10) fail("fewer than 10 closings for a B");
    end
    if (measure_guard) begin
      string seq;
      int    run;
      int    max_hi_run;
      int    max_lo_run;
      seq        = "";
      run        = 0;
      max_hi_run = 0;
      max_lo_run = 0;
      // Steady state: the middle half of the ARs, while both request VCs are backlogged.
      for (int i = ar_class_seq.size() / 4; i < 3 * ar_class_seq.size() / 4; i++) begin
        seq = {seq, ar_class_seq[i] ? "H" : "L"};
        if (i > ar_class_seq.size() / 4 && ar_class_seq[i] == ar_class_seq[i-1]) run++;
        else run = 1;
        if (ar_class_seq[i] && run > max_hi_run) max_hi_run = run;
        if (!ar_class_seq[i] && run > max_lo_run) max_lo_run = run;
      end
      $display("%s guard: AR classes in steady state %s", NAME, seq);
      $display("MEASURE %s guard: longest high-class run %0d, longest low-class run %0d", NAME,
               max_hi_run, max_lo_run);
      // The high class wins every tie, and the guard lets one low-class packet through after
      // HI_BURST high-class packets that passed it. With 128-bit flits both request VCs always
      // hold a complete header here, so the pattern is exact. With 64-bit flits a low-class
      // header is at times incomplete (its second flit not yet in the 2-flit VC buffer) when a
      // high-class packet ends; such a packet does not count, so only the low-class share is
      // checked.
      if (FLIT_W == 128 && (max_hi_run != 4 || max_lo_run != 1)) begin
        fail("class selection does not give HI_BURST high-class packets per low-class one");
      end
      if (ar_lo_cnt * 100 < (ar_lo_cnt + ar_hi_cnt) * 15) fail("low class starved");
      $display("MEASURE %s guard: high-class AR %0d, low-class AR %0d", NAME, ar_hi_cnt, ar_lo_cnt);
      $display("MEASURE %s requests accepted per cycle=%0.3f", NAME,
               real'(ar_cnt) * Period / real'(ar_last - ar_first + Period));
    end
    done = 1'b1;
  end

endmodule
