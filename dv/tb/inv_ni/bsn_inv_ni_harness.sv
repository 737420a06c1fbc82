// bsn_inv_ni_harness: one invalidation NI behind its tile link multiplexer, for one
// configuration, with the environment of the tile's local link (multicast document, invalidation
// port and tile link multiplexer).
// Router side: sends request packets (multicast invalidations, PKT_MCAST_INV, and unrolled
// copies, PKT_WR_REQ) on both request VCs and single response flits for the initiator NI on both
// response VCs, flit by flit interleaved, under credit flow control; receives the link's flits
// and returns their credits after a random delay (at most one per cycle).
// Initiator NI model: an output register that holds its flit while stalled, sending random
// request flits on its own credits, and a receiver of the response flits that returns credits.
// Subordinate: random AWREADY and WREADY, B in AW order after a random delay with a random
// response. Checks, from the specification: every AW (AWID 0, address, len, size, INCR, cache,
// prot, QoS), every W beat (data, strobes, WLAST, poison), at most four writes without their B,
// every B answered by one PKT_WR_RSP flit to the request's source (route, tag, stream, gen,
// QoS, response, protection bits) on a response VC, every initiator NI flit delivered in order,
// every response flit for the initiator NI delivered to it, and every credit returned.
module bsn_inv_ni_harness
  import bsn_pkg::*;
#(
    parameter string       NAME     = "server",
    parameter int unsigned MESH_X   = 4,
    parameter int unsigned X        = 1,
    parameter int unsigned Y        = 1,
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4
) (
    input  logic        clk,
    input  logic        rst,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned SideW = FLIT_W / 8;
  localparam int unsigned ParN = bsn_ras_pkg::grans(FLIT_W);
  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned MaxBeats = VC_DEPTH - 1;
  localparam int unsigned Outstanding = 4;
  localparam int unsigned OwnNode = Y * MESH_X + X;
  localparam logic [2:0] FlitSize = 3'($clog2(FLIT_W / 8));

  typedef struct packed {
    flit_type_e        ftype;
    vc_t               vc;
    logic [FLIT_W-1:0] data;
    logic [SideW-1:0]  side;
    logic [ParN-1:0]   dpar;
    logic [ParN-1:0]   poison;
  } tb_flit_t;

  typedef struct {
    bit                mc;
    int unsigned       vc;
    addr_t             addr;
    int unsigned       len;
    logic [2:0]        size;
    logic [1:0]        qos;
    txn_hdr_t          txn;
    coord_t            src_x;
    coord_t            src_y;
    axi_resp_e         bresp;
    logic [FLIT_W-1:0] data[4];
    logic [SideW-1:0]  strb[4];
    logic [ParN-1:0]   pois[4];
  } tb_pkt_t;

  // ---------------------------------------------------------------------------------------------
  // Design: the invalidation NI and the tile link multiplexer
  // ---------------------------------------------------------------------------------------------
  bsn_link_if #(.FLIT_W(FLIT_W)) rtr_in ();
  bsn_link_if #(.FLIT_W(FLIT_W)) rtr_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) ini_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) ini_in ();
  bsn_link_if #(.FLIT_W(FLIT_W)) inv_out ();
  bsn_link_if #(.FLIT_W(FLIT_W)) inv_in ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(FLIT_W),
      .ID_W  (1)
  ) axi ();

  logic ini_stall;
  logic inv_stall;
  logic mux_idle;
  logic inv_idle;
  logic dpar_err;
  logic hdr_err;
  vc_t  hdr_err_vc;
  logic pm_ack;
  logic pm_wake;

  bsn_inv_ni #(
      .MESH_X  (MESH_X),
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH)
  ) u_inv_ni (
      .clk         (clk),
      .rst         (rst),
      .node_x      (coord_t'(X)),
      .node_y      (coord_t'(Y)),
      .fault_cfg   ('0),
      .net_in      (inv_in),
      .net_out     (inv_out),
      .net_stall   (inv_stall),
      .axi         (axi),
      .dpar_en     (1'b1),
      .dpar_err    (dpar_err),
      .hpar_en     (1'b1),
      .hdr_err     (hdr_err),
      .hdr_err_vc  (hdr_err_vc),
      .idle        (inv_idle),
      .pm_sleep_req(1'b0),
      .pm_sleep_ack(pm_ack),
      .pm_wake     (pm_wake)
  );

  bsn_tile_link_mux #(
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH),
      .INV_PORT(1'b1)
  ) u_mux (
      .clk      (clk),
      .rst      (rst),
      .rtr_in   (rtr_in),
      .rtr_out  (rtr_out),
      .ini_out  (ini_out),
      .ini_in   (ini_in),
      .ini_stall(ini_stall),
      .inv_out  (inv_out),
      .inv_in   (inv_in),
      .inv_stall(inv_stall),
      .idle     (mux_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Test knobs (+test=)
  // ---------------------------------------------------------------------------------------------
  int unsigned n_pkts;  // request packets to the invalidation NI
  int unsigned n_rsp;  // response flits to the initiator NI
  int unsigned n_ini;  // request flits from the initiator NI
  int unsigned pct_rdy;  // AWREADY / WREADY percentage
  int unsigned b_delay;  // maximum B delay after WLAST
  int unsigned crd_delay;  // maximum credit return delay
  int unsigned pct_send;  // percentage of cycles the router side offers a flit
  int unsigned pct_ini;  // percentage of cycles the initiator NI model loads a flit
  int unsigned pct_err;  // percentage of B with an error response

  initial begin
    string t;
    if (!$value$plusargs("test=%s", t)) t = "inv_basic";
    n_pkts    = 40;
    n_rsp     = 0;
    n_ini     = 0;
    pct_rdy   = 100;
    b_delay   = 0;
    crd_delay = 0;
    pct_send  = 100;
    pct_ini   = 0;
    pct_err   = 0;
    case (t)
      "inv_basic": ;
      "inv_random": begin
        n_pkts    = 400;
        n_rsp     = 300;
        n_ini     = 300;
        pct_rdy   = 60;
        b_delay   = 8;
        crd_delay = 6;
        pct_send  = 70;
        pct_ini   = 40;
        pct_err   = 20;
      end
      "inv_mux": begin
        n_pkts    = 300;
        n_rsp     = 600;
        n_ini     = 1500;
        pct_rdy   = 100;
        b_delay   = 0;
        crd_delay = 0;
        pct_send  = 100;
        pct_ini   = 100;
        pct_err   = 10;
      end
      "inv_slow": begin
        n_pkts    = 200;
        n_rsp     = 100;
        n_ini     = 100;
        pct_rdy   = 15;
        b_delay   = 30;
        crd_delay = 12;
        pct_send  = 100;
        pct_ini   = 30;
        pct_err   = 30;
      end
      default: begin
        $display("%s: unknown test %s", NAME, t);
        errors++;
      end
    endcase
  end

  function automatic void fail(string msg);
    $display("%s ERROR @%0t: %s", NAME, $time, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Packet builders (from the specification's header layouts)
  // ---------------------------------------------------------------------------------------------
  tb_pkt_t pkts[$];  // every request packet, by index
  int unsigned acc_q[2][$];  // packet indices per request VC, in send order
  tb_flit_t send_q[4][$];  // flits per VC still to send from the router side
  tb_flit_t rsp_exp[4][$];  // response flits the initiator NI must receive, per VC

  function automatic tb_flit_t mk_flit(flit_type_e t, int unsigned vc, logic [FLIT_W-1:0] d,
                                       logic [SideW-1:0] s, logic [ParN-1:0] p);
    tb_flit_t                              f;
    logic     [bsn_ras_pkg::MAX_GRANS-1:0] par;
    par      = bsn_ras_pkg::gran_parity(bsn_ras_pkg::MAX_DATA_W'(d));
    f.ftype  = t;
    f.vc     = vc_t'(vc);
    f.data   = d;
    f.side   = s;
    f.dpar   = (t == FLIT_BODY || t == FLIT_TAIL) ? par[ParN-1:0] : '0;
    f.poison = p;
    return f;
  endfunction

  function automatic logic [FLIT_W-1:0] rand_data();
    logic [FLIT_W-1:0] d;
    for (int unsigned i = 0; i < FLIT_W / 32; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  function automatic void new_packet(int unsigned idx);
    tb_pkt_t                 p;
    logic        [HDR_W-1:0] h;
    int unsigned             vc;
    vc = $urandom_range(1);
    p.mc = ($urandom_range(99) < 60);
    p.vc = vc;
    p.len = $urandom_range(MaxBeats - 1);
    p.qos = 2'($urandom());
    p.txn = '0;
    p.txn.tag = 6'(idx);
    p.txn.stream = 4'($urandom());
    p.txn.gen = 1'($urandom());
    p.src_x = coord_t'($urandom_range(MESH_X - 1));
    p.src_y = coord_t'($urandom_range(MESH_X - 1));
    p.bresp = ($urandom_range(99) < pct_err) ?
        (($urandom_range(1) == 0) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY;
    if (p.mc) begin
      mcast_hdr_t       m;
      logic       [5:0] ofs;
      // The VC is in address bit 3 so that the bench can tell the two VCs' AWs apart.
      ofs           = {5'($urandom()), 1'(vc)};
      m             = '0;
      m.rt.pkt_type = PKT_MCAST_INV;
      m.rt.vnet     = VNET_REQ;
      m.rt.qos      = p.qos;
      m.rt.route    = PORT_L;
      m.rt.ports    = '0;
      m.rt.src_x    = p.src_x;
      m.rt.src_y    = p.src_y;
      m.rt.mcast    = 1'b1;
      m.txn         = p.txn;
      m.dst_mask    = mcast_mask_t'(1) << OwnNode;
      m.ofs         = ofs;
      m.len         = 2'(p.len);
      h             = bsn_ras_pkg::hdr_protect(HDR_W'(m), 1'b0);
      p.addr        = addr_t'(ofs) << 3;
      p.size        = FlitSize;
      send_q[vc].push_back(mk_flit(FLIT_HEAD, vc, h[FLIT_W-1:0], '0, '0));
    end else begin
      req_hdr_t r;
      r             = '0;
      r.rt.pkt_type = PKT_WR_REQ;
      r.rt.vnet     = VNET_REQ;
      r.rt.qos      = p.qos;
      r.rt.route    = PORT_L;
      r.rt.dst_x    = coord_t'(X);
      r.rt.dst_y    = coord_t'(Y);
      r.rt.src_x    = p.src_x;
      r.rt.src_y    = p.src_y;
      r.txn         = p.txn;
      r.addr        = (addr_t'($urandom()) << 4) | addr_t'(vc << 3);
      r.len         = 4'(p.len);
      r.size        = 3'($urandom_range(FlitSize));
      r.burst       = BURST_INCR;
      r.cache       = 4'($urandom());
      r.axqos       = 4'($urandom());
      h             = bsn_ras_pkg::hdr_protect(HDR_W'(r), 1'b0);
      p.addr        = r.addr;
      p.size        = r.size;
      if (HdrFlits == 1) begin
        send_q[vc].push_back(mk_flit(FLIT_HEAD, vc, h[FLIT_W-1:0], '0, '0));
      end else begin
        send_q[vc].push_back(mk_flit(FLIT_HEAD, vc, h[FLIT_W-1:0], '0, '0));
        send_q[vc].push_back(mk_flit(FLIT_BODY, vc, h[HDR_W-1-:FLIT_W], '0, '0));
      end
    end
    for (int unsigned b = 0; b <= p.len; b++) begin
      p.data[b] = rand_data();
      p.strb[b] = SideW'({$urandom(), $urandom()});
      p.pois[b] = ($urandom_range(99) < 10) ? ParN'($urandom()) : '0;
      send_q[vc].push_back(
          mk_flit((b == p.len) ? FLIT_TAIL : FLIT_BODY, vc, p.data[b], p.strb[b], p.pois[b]));
    end
    pkts.push_back(p);
    acc_q[vc].push_back(idx);
  endfunction

  function automatic void new_rsp_flit();
    int unsigned vc;
    tb_flit_t    f;
    vc = 2 + $urandom_range(1);
    f  = mk_flit(FLIT_HEAD_TAIL, vc, rand_data(), '0, '0);
    send_q[vc].push_back(f);
    rsp_exp[vc].push_back(f);
  endfunction

  // Initiator NI model's output register (below)
  logic            io_valid_q;
  tb_flit_t        io_flit_q;

  // ---------------------------------------------------------------------------------------------
  // Router side: transmitter on rtr_out (credits per VC), receiver on rtr_in (credit return)
  // ---------------------------------------------------------------------------------------------
  int unsigned     gen_pkts;
  int unsigned     gen_rsp;
  int              out_crd      [4];
  int              in_held      [4];  // flits received on rtr_in whose credit is not yet returned
  int unsigned     crd_due      [$];  // cycle at which a pending credit may return
  vc_t             crd_vc_q     [$];
  longint unsigned cyc;
  tb_flit_t        inv_exp      [$];  // response flits of the invalidation NI, in B order
  int unsigned     inv_rsp_seen;
  int unsigned     ini_seen;

  always_ff @(posedge clk) begin
    if (rst) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // Transmit on the negative edge: one flit per cycle from a VC with a flit and a credit.
  initial begin
    rtr_out.valid  = 1'b0;
    rtr_out.ftype  = FLIT_BODY;
    rtr_out.vc     = '0;
    rtr_out.data   = '0;
    rtr_out.side   = '0;
    rtr_out.dpar   = '0;
    rtr_out.poison = '0;
    for (int v = 0; v < 4; v++) out_crd[v] = VC_DEPTH;
    gen_pkts = 0;
    gen_rsp  = 0;
    @(negedge rst);
    forever begin
      int unsigned cand[$];
      @(negedge clk);
      cand.delete();
      rtr_out.valid = 1'b0;
      // Keep a few packets and response flits queued.
      while (gen_pkts < n_pkts && (send_q[0].size() + send_q[1].size()) < 3 * VC_DEPTH) begin
        new_packet(gen_pkts);
        gen_pkts++;
      end
      while (gen_rsp < n_rsp && (send_q[2].size() + send_q[3].size()) < 4) begin
        new_rsp_flit();
        gen_rsp++;
      end
      if ($urandom_range(99) >= pct_send) continue;
      for (int v = 0; v < 4; v++) if (send_q[v].size() > 0 && out_crd[v] > 0) cand.push_back(v);
      if (cand.size() > 0) begin
        int unsigned v;
        tb_flit_t    f;
        v = cand[$urandom_range(cand.size()-1)];
        f = send_q[v].pop_front();
        out_crd[v]--;
        rtr_out.valid  = 1'b1;
        rtr_out.ftype  = f.ftype;
        rtr_out.vc     = f.vc;
        rtr_out.data   = f.data;
        rtr_out.side   = f.side;
        rtr_out.dpar   = f.dpar;
        rtr_out.poison = f.poison;
      end
    end
  end

  // Credits from the link (rtr_out) at the positive edge: at most VC_DEPTH per VC.
  always @(posedge clk) begin
    if (!rst && rtr_out.crd_valid) begin
      out_crd[rtr_out.crd_vc]++;
      if (out_crd[rtr_out.crd_vc] > VC_DEPTH)
        fail($sformatf("credit overflow on VC %0d", rtr_out.crd_vc));
    end
  end

  // Receiver of rtr_in: check each flit, return its credit after a random delay.
  always @(posedge clk) begin
    if (!rst && rtr_in.valid) begin
      tb_flit_t f;
      f.ftype  = rtr_in.ftype;
      f.vc     = rtr_in.vc;
      f.data   = rtr_in.data;
      f.side   = rtr_in.side;
      f.dpar   = rtr_in.dpar;
      f.poison = rtr_in.poison;
      in_held[f.vc]++;
      if (in_held[f.vc] > VC_DEPTH) fail($sformatf("rtr_in: VC %0d past its credits", f.vc));
      crd_due.push_back(32'(cyc) + $urandom_range(crd_delay));
      crd_vc_q.push_back(f.vc);
      if (f.vc < vc_t'(VCS_PER_VNET)) begin
        // The initiator NI model's register holds the flit sent now (it changes at this edge).
        if (!(io_valid_q && !ini_stall)) begin
          fail("rtr_in: request flit that the initiator NI did not send");
        end else if (io_flit_q != f) begin
          fail("rtr_in: initiator NI flit changed");
        end
        ini_seen++;
      end else begin
        if (inv_exp.size() == 0) fail("rtr_in: response flit without a B");
        else if (f.ftype != FLIT_HEAD_TAIL || f.side != '0 || f.dpar != '0 || f.poison != '0 ||
                 f.data != inv_exp[0].data) begin
          fail($sformatf("rtr_in: response flit %h, expected %h", f.data, inv_exp[0].data));
          void'(inv_exp.pop_front());
        end else void'(inv_exp.pop_front());
        inv_rsp_seen++;
      end
    end
  end

  // Credit return on rtr_in: one per cycle, in receipt order once due.
  initial begin
    rtr_in.crd_valid = 1'b0;
    rtr_in.crd_vc    = '0;
    for (int v = 0; v < 4; v++) in_held[v] = 0;
    forever begin
      @(negedge clk);
      rtr_in.crd_valid = 1'b0;
      if (crd_due.size() > 0 && crd_due[0] <= 32'(cyc)) begin
        vc_t v;
        void'(crd_due.pop_front());
        v                = crd_vc_q.pop_front();
        rtr_in.crd_valid = 1'b1;
        rtr_in.crd_vc    = v;
        in_held[v]--;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Initiator NI model: output register with stall, credits of VC 0 and 1; response receiver
  // ---------------------------------------------------------------------------------------------
  int          ini_crd    [2];
  int unsigned ini_sent;
  int unsigned ini_crd_due[$];
  vc_t         ini_crd_vc [$];
  int unsigned rsp_seen;

  assign ini_out.valid  = io_valid_q;
  assign ini_out.ftype  = io_flit_q.ftype;
  assign ini_out.vc     = io_flit_q.vc;
  assign ini_out.data   = io_flit_q.data;
  assign ini_out.side   = io_flit_q.side;
  assign ini_out.dpar   = io_flit_q.dpar;
  assign ini_out.poison = io_flit_q.poison;

  always @(posedge clk) begin
    if (rst) begin
      io_valid_q <= 1'b0;
      ini_crd[0] = VC_DEPTH;
      ini_crd[1] = VC_DEPTH;
      ini_sent   = 0;
    end else begin
      logic     nv;
      tb_flit_t nf;
      if (ini_out.crd_valid) begin
        if (ini_out.crd_vc >= vc_t'(VCS_PER_VNET)) fail("initiator NI: credit of a response VC");
        else ini_crd[ini_out.crd_vc]++;
      end
      if (ini_stall && !io_valid_q) fail("initiator NI stalled without a flit");
      nv = io_valid_q;
      nf = io_flit_q;
      if (!ini_stall) begin
        nv = 1'b0;
        if (ini_sent < n_ini && $urandom_range(99) < pct_ini) begin
          int unsigned v;
          v = $urandom_range(1);
          if (ini_crd[v] > 0) begin
            ini_crd[v]--;
            ini_sent++;
            nv = 1'b1;
            nf = mk_flit(FLIT_HEAD_TAIL, v, rand_data(), '0, '0);
          end
        end
      end
      io_valid_q <= nv;
      io_flit_q  <= nf;
    end
  end

  always @(posedge clk) begin
    if (!rst && ini_in.valid) begin
      tb_flit_t f;
      f.ftype  = ini_in.ftype;
      f.vc     = ini_in.vc;
      f.data   = ini_in.data;
      f.side   = ini_in.side;
      f.dpar   = ini_in.dpar;
      f.poison = ini_in.poison;
      if (f.vc < vc_t'(VCS_PER_VNET)) fail("initiator NI received a request-network flit");
      else if (rsp_exp[f.vc].size() == 0 || rsp_exp[f.vc][0] != f) begin
        fail("initiator NI: response flit out of order or changed");
      end else void'(rsp_exp[f.vc].pop_front());
      rsp_seen++;
      ini_crd_due.push_back(32'(cyc) + $urandom_range(crd_delay));
      ini_crd_vc.push_back(f.vc);
    end
    if (!rst && inv_in.valid && inv_in.vc >= vc_t'(VCS_PER_VNET)) begin
      fail("invalidation NI received a response-network flit");
    end
  end

  initial begin
    ini_in.crd_valid = 1'b0;
    ini_in.crd_vc    = '0;
    forever begin
      @(negedge clk);
      ini_in.crd_valid = 1'b0;
      if (ini_crd_due.size() > 0 && ini_crd_due[0] <= 32'(cyc)) begin
        void'(ini_crd_due.pop_front());
        ini_in.crd_valid = 1'b1;
        ini_in.crd_vc    = ini_crd_vc.pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Subordinate: AW and W checks, B in AW order
  // ---------------------------------------------------------------------------------------------
  int unsigned w_q[$];  // packet of each handshaken AW, for its W beats
  int unsigned w_beat;
  int unsigned b_q[$];  // packet of each write whose WLAST is done
  int unsigned b_due[$];
  int unsigned aws;
  int unsigned bs;
  bit b_hs;  // a B handshake at the last positive edge

  function automatic tb_flit_t exp_rsp(tb_pkt_t p);
    rsp_hdr_t h;
    h             = '0;
    h.rt.pkt_type = PKT_WR_RSP;
    h.rt.vnet     = VNET_RSP;
    h.rt.qos      = p.qos;
    h.rt.route    = xy_route(coord_t'(X), coord_t'(Y), p.src_x, p.src_y);
    h.rt.dst_x    = p.src_x;
    h.rt.dst_y    = p.src_y;
    h.rt.src_x    = coord_t'(X);
    h.rt.src_y    = coord_t'(Y);
    h.txn.tag     = p.txn.tag;
    h.txn.stream  = p.txn.stream;
    h.txn.gen     = p.txn.gen;
    h.resp        = p.bresp;
    h             = bsn_ras_pkg::hdr_protect(HDR_W'(h), 1'b1);
    return mk_flit(FLIT_HEAD_TAIL, 2, FLIT_W'(h[RSP_HDR_USED_W-1:0]), '0, '0);
  endfunction

  initial begin
    axi.awready = 1'b0;
    axi.wready  = 1'b0;
    axi.bvalid  = 1'b0;
    axi.bid     = '0;
    axi.bresp   = '0;
    axi.arready = 1'b0;
    axi.rvalid  = 1'b0;
    axi.rid     = '0;
    axi.rdata   = '0;
    axi.rresp   = '0;
    axi.rlast   = 1'b0;
    axi.rpoison = '0;
    forever begin
      @(negedge clk);
      axi.awready = ($urandom_range(99) < pct_rdy);
      axi.wready  = ($urandom_range(99) < pct_rdy);
      if (b_hs) begin
        axi.bvalid = 1'b0;
        b_hs       = 1'b0;
      end
      if (!axi.bvalid && b_q.size() > 0 && b_due[0] <= 32'(cyc)) begin
        axi.bvalid = 1'b1;
        axi.bresp  = pkts[b_q[0]].bresp;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      w_beat = 0;
      aws    = 0;
      bs     = 0;
      b_hs   = 1'b0;
    end else begin
      if (axi.arvalid) fail("AR on the invalidation port");
      if (axi.awvalid && axi.awready) begin
        int unsigned vc;
        vc = 32'(axi.awaddr[3]);
        if (acc_q[vc].size() == 0) begin
          fail($sformatf("AW %h without a packet", axi.awaddr));
        end else begin
          tb_pkt_t p;
          p = pkts[acc_q[vc][0]];
          if (axi.awid != '0 || axi.awaddr != p.addr || axi.awlen != 8'(p.len) ||
              axi.awsize != p.size || axi.awburst != BURST_INCR || axi.awlock ||
              axi.awcache != '0 || axi.awprot != '0 || axi.awqos != {p.qos, 2'b00} ||
              axi.awatop != '0) begin
            fail($sformatf(
                 "AW addr %h len %0d size %0d qos %h, expected %h %0d %0d %h (%s)",
                 axi.awaddr,
                 axi.awlen,
                 axi.awsize,
                 axi.awqos,
                 p.addr,
                 p.len,
                 p.size,
                 {
                   p.qos, 2'b00
                 },
                 p.mc ? "multicast" : "copy"
                 ));
          end
          w_q.push_back(acc_q[vc].pop_front());
        end
        aws++;
        if (aws - bs > Outstanding) fail("more than four writes without their B");
      end
      if (axi.wvalid && axi.wready) begin
        if (w_q.size() == 0) begin
          fail("W before its AW");
        end else begin
          tb_pkt_t p;
          p = pkts[w_q[0]];
          if (axi.wdata != p.data[w_beat] || axi.wstrb != p.strb[w_beat] ||
              axi.wpoison != p.pois[w_beat] || axi.wlast != (w_beat == p.len)) begin
            fail($sformatf(
                 "W beat %0d of packet %0d: data %h strb %h poison %b last %0d",
                 w_beat,
                 w_q[0],
                 axi.wdata,
                 axi.wstrb,
                 axi.wpoison,
                 axi.wlast
                 ));
          end
          if (w_beat == p.len) begin
            b_q.push_back(w_q.pop_front());
            b_due.push_back(32'(cyc) + $urandom_range(b_delay));
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (axi.bvalid && axi.bready) begin
        inv_exp.push_back(exp_rsp(pkts[b_q[0]]));
        void'(b_q.pop_front());
        void'(b_due.pop_front());
        bs++;
        b_hs = 1'b1;
      end
      if (dpar_err) fail("data parity error on a good beat");
      if (hdr_err) fail($sformatf("header error on a good header (VC %0d)", hdr_err_vc));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // End: everything sent, answered, delivered, every credit back, both units idle
  // ---------------------------------------------------------------------------------------------
  initial begin
    done         = 1'b0;
    errors       = 0;
    inv_rsp_seen = 0;
    ini_seen     = 0;
    rsp_seen     = 0;
    @(negedge rst);
    wait (gen_pkts == n_pkts && gen_rsp == n_rsp && inv_rsp_seen == n_pkts && ini_sent == n_ini &&
          ini_seen == n_ini && rsp_seen == n_rsp);
    repeat (crd_delay + 20) @(posedge clk);
    for (int v = 0; v < 4; v++) begin
      if (out_crd[v] != VC_DEPTH)
        fail($sformatf("VC %0d: %0d of %0d credits back", v, out_crd[v], VC_DEPTH));
      if (in_held[v] != 0) fail($sformatf("rtr_in VC %0d: %0d credits held", v, in_held[v]));
    end
    if (ini_crd[0] != VC_DEPTH || ini_crd[1] != VC_DEPTH) fail("initiator NI credits not back");
    if (!mux_idle || !inv_idle) fail("tile link multiplexer or invalidation NI not idle");
    $display("%s: %0d packets (%0d B), %0d initiator flits, %0d response flits, %0d errors", NAME,
             n_pkts, bs, ini_seen, rsp_seen, errors);
    done = 1'b1;
  end

  logic unused;
  assign unused = ^{pm_ack, pm_wake};

endmodule
