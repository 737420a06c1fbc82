// Multicast harness of the initiator NI for one configuration (test ini_ni_mcast).
//
// Function: one bsn_ini_ni with the configuration's multicast window and invalidation nodes, a
// plain AXI manager (tasks), a request-link sink that returns one credit per flit one cycle
// later and records every flit, and a response driver that sends write responses with chosen
// tags and codes. The directed cases follow the multicast document (sections Address window and
// groups, Multicast packet, Initiator NI); the expected destination set, port set, header
// fields and responses are computed here from that text (the port set by this file's own XY
// first-hop function), not taken from the design:
// - multicast writes (1 beat up to the limit, random strobes) to groups with random sets: one
//   packet, its header fields and beats; one B per write only after the last of popcount(set)
//   responses, with the worst code of them;
// - the error cases (read in the window, too long, non-INCR past one beat, past the slot,
//   exclusive, empty group): no flit on the link, the response code and the error event kind;
// - unrolled writes (fault_map_any high): one unicast write copy per destination in ascending
//   node order with the slot offset as address, flit-width size, INCR, the one tag; one B;
// - a multicast write and a unicast write of one ID: their B in AXI order.
// Latency: none checked. Handshakes: AXI4 and the link credits.
module ini_ni_mcast_harness #(
    parameter string                                  NAME           = "cfg",
    parameter int unsigned                            MESH_X         = 4,
    parameter int unsigned                            X              = 0,
    parameter int unsigned                            Y              = 0,
    parameter int unsigned                            FLIT_W         = 128,
    parameter int unsigned                            VC_DEPTH       = 4,
    parameter int unsigned                            AXI_ID_W       = 8,
    parameter int unsigned                            ROB_ENTRIES    = 64,
    parameter int unsigned                            ID_TRK_ENTRIES = 16,
    parameter int unsigned                            NUM_REGIONS    = 2,
    parameter bsn_pkg::region_t     [NUM_REGIONS-1:0] REGION_TABLE   = '0,
    parameter int unsigned                            NUM_MEM        = 4,
    parameter bsn_pkg::node_id_t    [    NUM_MEM-1:0] MEM_NODES      = '0,
    parameter bsn_pkg::addr_t                         MCAST_BASE     = '0,
    parameter bsn_pkg::mcast_mask_t                   INV_NODE_MASK  = '0
) (
    input  logic        clk,
    input  logic        rst,
    output bit          done,
    output int unsigned errors
);
  import bsn_pkg::*;

  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned Bytes = FLIT_W / 8;
  localparam int unsigned MaxBeats = VC_DEPTH - 1;  // the multicast limit at the NI

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (AXI_ID_W)
  ) axi ();
  bsn_link_if #(.FLIT_W(FLIT_W)) req_link ();
  bsn_link_if #(.FLIT_W(FLIT_W)) rsp_link ();

  logic                             decerr_valid;
  decerr_event_t                    decerr_info;
  mcast_mask_t   [MCAST_GROUPS-1:0] masks;
  logic                             fault_any;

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
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .node_x       (coord_t'(X)),
      .node_y       (coord_t'(Y)),
      .ini_index    (4'd5),
      .mcast_mask   (masks),
      .fault_map_any(fault_any),
      .axi          (axi),
      .net_out      (req_link),
      .net_in       (rsp_link),
      .decerr_valid (decerr_valid),
      .decerr_info  (decerr_info)
  );

  task automatic err(string msg);
    $display("ERROR %s: %s", NAME, msg);
    errors++;
  endtask

  // What the run checked, for the log.
  int unsigned n_mc_pkts;
  int unsigned n_copies;
  int unsigned n_rsps;
  int unsigned n_refused;

  // ---------------------------------------------------------------------------------------------
  // Request link sink: every flit recorded, its credit returned in the next cycle
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    flit_type_e        ftype;
    vc_t               vc;
    logic [FLIT_W-1:0] data;
    logic [Bytes-1:0]  side;
  } flit_t;

  flit_t         flits [$];
  decerr_event_t events[$];

  always @(posedge clk) begin
    if (rst) begin
      req_link.crd_valid <= 1'b0;
    end else begin
      req_link.crd_valid <= req_link.valid;
      req_link.crd_vc    <= req_link.vc;
      if (req_link.valid) begin
        flits.push_back('{req_link.ftype, req_link.vc, req_link.data, req_link.side});
      end
      if (decerr_valid) events.push_back(decerr_info);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response driver: one write response flit (the reorder buffer sinks every flit at once)
  // ---------------------------------------------------------------------------------------------
  task automatic send_wrsp(logic [TAG_W-1:0] tag, gen_t gen, logic [1:0] resp);
    rsp_hdr_t h;
    h             = '0;
    h.rt.pkt_type = PKT_WR_RSP;
    h.rt.vnet     = VNET_RSP;
    h.rt.route    = PORT_L;
    h.rt.dst_x    = coord_t'(X);
    h.rt.dst_y    = coord_t'(Y);
    h.txn.tag     = tag;
    h.txn.gen     = gen;
    h.resp        = axi_resp_e'(resp);
    h             = rsp_hdr_t'(bsn_ras_pkg::hdr_protect(h, 1'b1));
    @(negedge clk);
    rsp_link.valid = 1'b1;
    rsp_link.ftype = FLIT_HEAD_TAIL;
    rsp_link.vc    = VC_RSP_ESCAPE;
    rsp_link.data  = FLIT_W'(h[RSP_HDR_USED_W-1:0]);
    rsp_link.side  = '0;
    @(negedge clk);
    rsp_link.valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  // Handshake discipline: inputs change at the falling edge; a handshake takes place at the
  // rising edge after a falling edge that saw valid and ready (every ready and valid of the NI
  // comes from registers or logic of registers).
  typedef enum {
    HS_AW,
    HS_W,
    HS_AR
  } hs_e;

  task automatic wait_hs(hs_e ch);
    bit r;
    forever begin
      r = (ch == HS_AW) ? axi.awready : (ch == HS_W) ? axi.wready : axi.arready;
      @(posedge clk);
      @(negedge clk);
      if (r) break;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // AXI manager
  // ---------------------------------------------------------------------------------------------
  task automatic aw_send(logic [AXI_ID_W-1:0] id, addr_t a, int unsigned len, logic [2:0] size,
                         logic [1:0] burst, logic lock, logic [5:0] atop);
    @(negedge clk);
    axi.awvalid = 1'b1;
    axi.awid    = id;
    axi.awaddr  = a;
    axi.awlen   = 8'(len);
    axi.awsize  = size;
    axi.awburst = burst;
    axi.awlock  = lock;
    axi.awatop  = atop;
    axi.awcache = '0;
    axi.awprot  = '0;
    axi.awqos   = 4'h4;
    wait_hs(HS_AW);
    axi.awvalid = 1'b0;
  endtask

  logic [FLIT_W-1:0] w_sent_data[$];
  logic [ Bytes-1:0] w_sent_strb[$];

  task automatic w_send(int unsigned len);
    @(negedge clk);
    for (int unsigned b = 0; b <= len; b++) begin
      logic [FLIT_W-1:0] d;
      logic [ Bytes-1:0] s;
      for (int k = 0; k < FLIT_W / 32; k++) d[32*k+:32] = $urandom;
      s = Bytes'({$urandom, $urandom}) | Bytes'(1);
      w_sent_data.push_back(d);
      w_sent_strb.push_back(s);
      axi.wvalid = 1'b1;
      axi.wdata  = d;
      axi.wstrb  = s;
      axi.wlast  = (b == len);
      wait_hs(HS_W);
    end
    axi.wvalid = 1'b0;
  endtask

  task automatic wait_b(logic [AXI_ID_W-1:0] id, logic [1:0] exp, string ctx);
    int unsigned n;
    n = 0;
    @(negedge clk);
    while (!axi.bvalid && n < 2000) begin
      @(negedge clk);
      n++;
    end
    if (!axi.bvalid) begin
      err({ctx, ": no B"});
      return;
    end
    if (axi.bid !== id || axi.bresp !== exp) begin
      err($sformatf(
          "%s: B ID %0h resp %0d, expected ID %0h resp %0d", ctx, axi.bid, axi.bresp, id, exp));
    end
    // bready is high: the B is taken at the next rising edge.
    @(posedge clk);
  endtask

  task automatic expect_no_b(int unsigned cycles, string ctx);
    repeat (cycles) begin
      @(negedge clk);
      if (axi.bvalid) err({ctx, ": B before its last response"});
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Expected values from the specification
  // ---------------------------------------------------------------------------------------------
  // First XY hop from this node toward node n: x first, then y; port numbers L 0 N 1 E 2 S 3 W 4.
  function automatic int unsigned first_hop(int unsigned n);
    int unsigned dx;
    int unsigned dy;
    dx = n % MESH_X;
    dy = n / MESH_X;
    if (dx > X) return 2;
    if (dx < X) return 4;
    if (dy > Y) return 1;
    if (dy < Y) return 3;
    return 0;
  endfunction

  function automatic logic [4:0] exp_ports(mcast_mask_t set);
    logic [4:0] p;
    p = '0;
    for (int unsigned n = 0; n < MCAST_MASK_W; n++) if (set[n]) p[first_hop(n)] = 1'b1;
    return p;
  endfunction

  function automatic logic [1:0] worst(logic [1:0] a, logic [1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic addr_t win_addr(int unsigned g, int unsigned ofs);
    return MCAST_BASE + addr_t'(g * 512 + ofs);
  endfunction

  function automatic mcast_mask_t rand_set();
    mcast_mask_t m;
    do m = mcast_mask_t'($urandom) & INV_NODE_MASK; while (m == '0);
    return m;
  endfunction

  task automatic wait_flits(int unsigned n);
    int unsigned k;
    k = 0;
    while (flits.size() < n && k < 3000) begin
      @(posedge clk);
      k++;
    end
    if (flits.size() < n) err($sformatf("%0d flits on the link, expected %0d", flits.size(), n));
  endtask

  // Beats of the packet starting at flit f against the beats sent on W.
  task automatic check_beats(int unsigned f, int unsigned len, string ctx);
    for (int unsigned b = 0; b <= len; b++) begin
      flit_t      x;
      flit_type_e et;
      x  = flits[f+b];
      et = (b == len) ? FLIT_TAIL : FLIT_BODY;
      if (x.ftype != et || x.data !== w_sent_data[b] || x.side !== w_sent_strb[b]) begin
        err($sformatf("%s: beat %0d type %0d data or strobes differ from W", ctx, b, x.ftype));
      end
    end
  endtask

  // One multicast write: its packet, then popcount(set) responses; B only after the last.
  task automatic mc_write(int unsigned g, int unsigned len, bit unroll);
    mcast_mask_t             set;
    addr_t                   a;
    int unsigned             ofs;
    int unsigned             cnt;
    int unsigned             f;
    int unsigned             nodes[$];
    logic        [      1:0] codes[$];
    logic        [      1:0] exp;
    logic        [TAG_W-1:0] tag;
    gen_t                    gen;
    string                   ctx;
    set = rand_set();
    masks[g] = set | ~INV_NODE_MASK;  // bits of other nodes must be ignored
    fault_any = unroll;
    ofs = 8 * $urandom_range(63 - len * Bytes / 8, 0);
    a = win_addr(g, ofs);
    ctx = $sformatf("%s write group %0d set %h len %0d", unroll ? "unrolled" : "multicast", g, set,
                    len);
    for (int unsigned n = 0; n < MCAST_MASK_W; n++) if (set[n]) nodes.push_back(n);
    flits.delete();
    w_sent_data.delete();
    w_sent_strb.delete();
    fork
      aw_send(AXI_ID_W'(3), a, len, 3'($clog2(Bytes)), BURST_INCR, 1'b0, 6'd0);
      w_send(len);
    join
    if (!unroll) begin
      mcast_hdr_t h;
      wait_flits(len + 2);
      h = mcast_hdr_t'(HDR_W'(flits[0].data[MCAST_HDR_USED_W-1:0]));
      if (flits[0].ftype != FLIT_HEAD || h.rt.pkt_type != PKT_MCAST_INV || h.rt.mcast != 1'b1 ||
          h.rt.vnet != VNET_REQ || h.rt.route != PORT_L || h.rt.ports != exp_ports(
              set
          ) || h.rt.src_x != coord_t'(X) || h.rt.src_y != coord_t'(Y) || h.dst_mask != set ||
              h.ofs != 6'(ofs / 8) || h.len != 2'(len) || h.rt.qos != 2'd1 ||
              !bsn_ras_pkg::hdr_routing_ok(
              h[bsn_ras_pkg::HPAR_BIT:0]
          ) || !bsn_ras_pkg::hdr_tpar_ok(
              HDR_W'(h), 1'b0
          )) begin
        err($sformatf(
            "%s: header %h (ports %b, expected %b)", ctx, h[63:0], h.rt.ports, exp_ports(set)));
      end
      if ((flits[0].data >> MCAST_HDR_USED_W) != '0) begin
        err({ctx, ": header bits above 63 not zero"});
      end
      check_beats(1, len, ctx);
      tag = h.txn.tag;
      gen = h.txn.gen;
      cnt = 1;
      n_mc_pkts++;
    end else begin
      wait_flits(nodes.size() * (HdrFlits + len + 1));
      f = 0;
      foreach (nodes[i]) begin
        req_hdr_t             h;
        logic     [HDR_W-1:0] bits;
        bits = (HdrFlits == 1) ? HDR_W'(flits[f].data) : {flits[f+1].data, flits[f].data};
        h    = req_hdr_t'(bits);
        if (i == 0) begin
          tag = h.txn.tag;
          gen = h.txn.gen;
        end
        if (flits[f].ftype != FLIT_HEAD || h.rt.pkt_type != PKT_WR_REQ || h.rt.mcast ||
            int'(h.rt.dst_x) != nodes[i] % MESH_X || int'(h.rt.dst_y) != nodes[i] / MESH_X ||
            int'(h.rt.route) != first_hop(
                nodes[i]
            ) || h.addr != addr_t'(ofs) || h.len != 4'(len) || int'(h.size) != $clog2(
                Bytes
            ) || h.burst != BURST_INCR || h.txn.tag != tag || h.txn.gen != gen ||
                !bsn_ras_pkg::hdr_routing_ok(
                bits[bsn_ras_pkg::HPAR_BIT:0]
            ) || !bsn_ras_pkg::hdr_tpar_ok(
                bits, 1'b0
            )) begin
          err($sformatf(
              "%s: copy %0d (node %0d) header dst (%0d,%0d) route %0d addr %h",
              ctx,
              i,
              nodes[i],
              h.rt.dst_x,
              h.rt.dst_y,
              h.rt.route,
              h.addr
              ));
        end
        check_beats(f + HdrFlits, len, $sformatf("%s copy %0d", ctx, i));
        f += HdrFlits + len + 1;
        n_copies++;
      end
      cnt = nodes.size();
    end
    repeat (20) @(posedge clk);
    if (flits.size() != (unroll ? nodes.size() * (HdrFlits + len + 1) : len + 2)) begin
      err($sformatf("%s: %0d flits on the link", ctx, flits.size()));
    end
    // One response per destination, codes random with the worst one anywhere.
    exp = RESP_OKAY;
    foreach (nodes[i]) begin
      logic [1:0] c;
      c = (i % 4 == 3) ? RESP_SLVERR : (($urandom_range(9, 0) == 0) ? RESP_DECERR : RESP_OKAY);
      codes.push_back(c);
      exp = worst(exp, c);
    end
    foreach (codes[i]) begin
      n_rsps++;
      send_wrsp(tag, gen, codes[i]);
      if (i + 1 < codes.size()) expect_no_b(3, ctx);
    end
    wait_b(AXI_ID_W'(3), exp, ctx);
    if (unroll) cnt = nodes.size();
    if (cnt == 0) err({ctx, ": nothing sent"});
  endtask

  // A refused access: no flit, its response and its error event kind.
  task automatic refused_write(addr_t a, int unsigned len, logic [1:0] burst, logic lock,
                               logic [5:0] atop, logic [1:0] exp, logic [3:0] kind, string ctx);
    flits.delete();
    events.delete();
    w_sent_data.delete();
    w_sent_strb.delete();
    fork
      aw_send(AXI_ID_W'(1), a, len, 3'($clog2(Bytes)), burst, lock, atop);
      w_send(len);
    join
    wait_b(AXI_ID_W'(1), exp, ctx);
    repeat (10) @(posedge clk);
    n_refused++;
    if (flits.size() != 0) err({ctx, ": flits on the link"});
    if (events.size() != 1 || events[0].kind != kind || events[0].addr != a ||
        !events[0].is_write) begin
      err($sformatf(
          "%s: %0d error events, kind %0d (expected one of kind %0d)",
          ctx,
          events.size(),
          (events.size() != 0) ? events[0].kind : 0,
          kind
          ));
    end
  endtask

  task automatic refused_read(addr_t a, int unsigned len);
    flits.delete();
    events.delete();
    @(negedge clk);
    axi.arvalid = 1'b1;
    axi.arid    = AXI_ID_W'(2);
    axi.araddr  = a;
    axi.arlen   = 8'(len);
    axi.arsize  = 3'($clog2(Bytes));
    axi.arburst = BURST_INCR;
    axi.arlock  = 1'b0;
    axi.arcache = '0;
    axi.arprot  = '0;
    axi.arqos   = '0;
    wait_hs(HS_AR);
    axi.arvalid = 1'b0;
    for (int unsigned b = 0; b <= len; b++) begin
      int unsigned n;
      n = 0;
      while (!axi.rvalid && n < 2000) begin
        @(negedge clk);
        n++;
      end
      if (!axi.rvalid || axi.rresp !== RESP_DECERR || axi.rlast !== (b == len)) begin
        err($sformatf("read in the window: beat %0d resp %0d last %0d", b, axi.rresp, axi.rlast));
      end
      @(negedge clk);
    end
    repeat (10) @(posedge clk);
    if (flits.size() != 0) err("read in the window: flits on the link");
    if (events.size() != 1 || events[0].kind != ERR_KIND_MCAST_RD || events[0].is_write) begin
      err("read in the window: error event missing or of the wrong kind");
    end
  endtask

  // A multicast write then a unicast write of the same ID: B in AXI order.
  task automatic order_case();
    addr_t                   ra;
    logic        [TAG_W-1:0] mtag;
    gen_t                    mgen;
    req_hdr_t                uh;
    mcast_hdr_t              mh;
    int unsigned             n;
    fault_any = 1'b0;
    masks[1]  = INV_NODE_MASK;
    ra        = REGION_TABLE[0].base;
    flits.delete();
    w_sent_data.delete();
    w_sent_strb.delete();
    fork
      aw_send(AXI_ID_W'(3), win_addr(1, 0), 0, 3'($clog2(Bytes)), BURST_INCR, 1'b0, 6'd0);
      w_send(0);
    join
    fork
      aw_send(AXI_ID_W'(3), ra, 0, 3'($clog2(Bytes)), BURST_INCR, 1'b0, 6'd0);
      w_send(0);
    join
    wait_flits(2 + HdrFlits + 1);
    mh   = mcast_hdr_t'(HDR_W'(flits[0].data[MCAST_HDR_USED_W-1:0]));
    mtag = mh.txn.tag;
    mgen = mh.txn.gen;
    uh   = req_hdr_t'((HdrFlits == 1) ? HDR_W'(flits[2].data) : {flits[3].data, flits[2].data});
    send_wrsp(uh.txn.tag, uh.txn.gen, RESP_OKAY);
    expect_no_b(20, "unicast write behind a multicast write");
    n = $countones(INV_NODE_MASK);
    for (int unsigned i = 0; i < n; i++) send_wrsp(mtag, mgen, RESP_OKAY);
    wait_b(AXI_ID_W'(3), RESP_OKAY, "multicast write before the unicast one");
    wait_b(AXI_ID_W'(3), RESP_OKAY, "unicast write after the multicast one");
  endtask

  initial begin
    errors          = 0;
    done            = 0;
    n_mc_pkts       = 0;
    n_copies        = 0;
    n_rsps          = 0;
    n_refused       = 0;
    masks           = '0;
    fault_any       = 1'b0;
    axi.awvalid     = 1'b0;
    axi.wvalid      = 1'b0;
    axi.arvalid     = 1'b0;
    axi.bready      = 1'b1;
    axi.rready      = 1'b1;
    axi.wpoison     = '0;
    rsp_link.valid  = 1'b0;
    rsp_link.dpar   = '0;
    rsp_link.poison = '0;
    @(negedge rst);
    repeat (5) @(posedge clk);
    for (int unsigned k = 0; k < 24; k++) begin
      mc_write($urandom_range(MCAST_GROUPS - 1, 0), $urandom_range(MaxBeats - 1, 0), 1'b0);
    end
    for (int unsigned k = 0; k < 12; k++) begin
      mc_write($urandom_range(MCAST_GROUPS - 1, 0), $urandom_range(MaxBeats - 1, 0), 1'b1);
    end
    fault_any = 1'b0;
    masks[2]  = INV_NODE_MASK;
    masks[3]  = ~INV_NODE_MASK;  // only nodes without an invalidation port: empty
    refused_read(win_addr(2, 16), 1);
    refused_write(win_addr(2, 0), MaxBeats, BURST_INCR, 1'b0, 6'd0, RESP_SLVERR, ERR_KIND_MCAST_FMT,
                  "too long");
    refused_write(win_addr(2, 0), 1, BURST_FIXED, 1'b0, 6'd0, RESP_SLVERR, ERR_KIND_MCAST_FMT,
                  "FIXED of two beats");
    if (MaxBeats > 1) begin
      refused_write(win_addr(2, 512 - Bytes), 1, BURST_INCR, 1'b0, 6'd0, RESP_SLVERR,
                    ERR_KIND_MCAST_FMT, "past its slot");
    end
    refused_write(win_addr(2, 0), 0, BURST_INCR, 1'b1, 6'd0, RESP_SLVERR, ERR_KIND_MCAST_FMT,
                  "exclusive");
    refused_write(win_addr(3, 8), 0, BURST_INCR, 1'b0, 6'd0, RESP_DECERR, ERR_KIND_MCAST_EMPTY,
                  "empty group");
    order_case();
    repeat (50) @(posedge clk);
    $display("INFO  %s: %0d multicast packets, %0d unrolled copies, %0d responses gathered,", NAME,
             n_mc_pkts, n_copies, n_rsps);
    $display("INFO  %s: %0d refused writes and one refused read checked", NAME, n_refused);
    done = 1;
  end

endmodule
