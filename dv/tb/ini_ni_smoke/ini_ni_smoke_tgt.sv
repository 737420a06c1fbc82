// Bring-up target model for the initiator NI: the trivial response loop of ini_ni_smoke.
//
// Function: receives the NI's request flits (returns one credit per flit after a random delay,
// at most one per cycle), checks the credit discipline, per-VC packet contiguity and every header
// field against an independent decode of the address, applies write beats to a byte memory and
// answers each request packet with a response packet (read: header then R beats from the memory;
// write: one flit) on VC 2 or 3, in random order after a random delay, within the credits of the
// NI's response input. Every received request header is logged with its arrival cycle.
// Latency: a response starts at the earliest one cycle after its request's tail.
// Handshakes: link credits only (no ready).
module ini_ni_smoke_tgt #(
    parameter int unsigned                         FLIT_W      = 128,
    parameter int unsigned                         VC_DEPTH    = 4,
    parameter int unsigned                         MESH_X      = 4,
    parameter int unsigned                         X           = 0,
    parameter int unsigned                         Y           = 0,
    parameter int unsigned                         NUM_REGIONS = 2,
    parameter bsn_pkg::region_t  [NUM_REGIONS-1:0] REGIONS     = '0,
    parameter int unsigned                         NUM_MEM     = 4,
    parameter bsn_pkg::node_id_t [    NUM_MEM-1:0] MEM_NODES   = '0
) (
    input  logic          clk,
    input  logic          rst,
    input  longint        cycle,          // cycle count of the harness
    // Request link from the NI (this model is the receiver)
           bsn_link_if.rx req,
    // Response link to the NI (this model is the transmitter)
           bsn_link_if.tx rsp,
    // Knobs
    input  int unsigned   crd_delay_max,  // cycles before a credit returns, 0..max
    input  int unsigned   rsp_delay_max,  // cycles before a response may start, 0..max
    input  bit            rsp_shuffle,    // answer pending requests in random order
    input  bit            rsp_hold,       // hold all responses (to fill the NI)
    output int unsigned   errors,
    output int unsigned   pkts_rx
);
  import bsn_pkg::*;

  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned Bytes = FLIT_W / 8;

  typedef struct {
    req_hdr_t          hdr;
    longint            cycle;    // cycle of the head flit
    logic [FLIT_W-1:0] data[$];
    logic [Bytes-1:0]  strb[$];
  } pkt_t;

  typedef struct {
    flit_type_e        ftype;
    logic [FLIT_W-1:0] data;
    logic [Bytes-1:0]  side;
  } flit_t;

  typedef struct {
    flit_t  flits[$];
    longint ready_cycle;
  } rsp_t;

  byte unsigned             mem        [longint unsigned];
  pkt_t                     log_q      [$];  // every received request header (for the test)
  // Per request VC reassembly state
  pkt_t                     rx_pkt     [2];
  int                       rx_hdr_cnt [2];
  bit                       rx_busy    [2];
  logic         [HDR_W-1:0] rx_hdr_bits[2];
  int                       occ        [2];  // flits held (sent minus credits returned)
  longint                   crd_due    [$];
  int                       crd_vc_q   [$];
  rsp_t                     pend       [$];
  rsp_t                     tx_cur     [2];
  bit                       tx_busy    [2];
  int                       tx_crd     [2];
  int                       tx_rr;

  function automatic byte unsigned mem_default(longint unsigned a);
    return byte'((a * 8'd37) ^ (a >> 8) ^ 8'h5a);
  endfunction

  function automatic byte unsigned mem_rd(longint unsigned a);
    if (mem.exists(a)) return mem[a];
    return mem_default(a);
  endfunction

  // Address of beat i of a burst (AXI4 rules), independent of the NI.
  function automatic longint unsigned beat_addr(longint unsigned start, int size, int len,
                                                axi_burst_e burst, int i);
    longint unsigned nbytes;
    longint unsigned aligned;
    longint unsigned wrap_size;
    longint unsigned lower;
    longint unsigned a;
    nbytes  = 64'd1 << size;
    aligned = (start / nbytes) * nbytes;
    if (burst == BURST_FIXED) return start;
    if (i == 0) return start;
    a = aligned + i * nbytes;
    if (burst == BURST_WRAP) begin
      wrap_size = nbytes * (len + 1);
      lower     = (start / wrap_size) * wrap_size;
      if (a >= lower + wrap_size) a = a - wrap_size;
    end
    return a;
  endfunction

  // Independent decode: target node of an address, or -1.
  function automatic int decode_node(longint unsigned a);
    for (int r = 0; r < NUM_REGIONS; r++) begin
      longint unsigned sz;
      sz = 64'd1 << REGIONS[r].size_log2;
      if (a >= REGIONS[r].base && a < REGIONS[r].base + sz) begin
        if (REGIONS[r].interleaved) return int'(MEM_NODES[(a>>12)&(NUM_MEM-1)]);
        return int'(REGIONS[r].tgt_node);
      end
    end
    return -1;
  endfunction

  function automatic port_e exp_route(int dx, int dy);
    if (dx > int'(X)) return PORT_E;
    if (dx < int'(X)) return PORT_W;
    if (dy > int'(Y)) return PORT_N;
    if (dy < int'(Y)) return PORT_S;
    return PORT_L;
  endfunction

  task automatic err(string msg);
    $display("ERROR %m cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  task automatic check_hdr(req_hdr_t h, int vc);
    int node;
    node = decode_node(h.addr);
    if (node < 0) err($sformatf("request packet for unmapped address %h", h.addr));
    else begin
      if (int'(h.rt.dst_x) != node % MESH_X || int'(h.rt.dst_y) != node / MESH_X)
        err($sformatf(
            "dst (%0d,%0d) for addr %h, expected node %0d", h.rt.dst_x, h.rt.dst_y, h.addr, node));
      if (h.rt.route != exp_route(node % MESH_X, node / MESH_X))
        err($sformatf("route %0d wrong for node %0d", h.rt.route, node));
    end
    if (h.rt.src_x != coord_t'(X) || h.rt.src_y != coord_t'(Y)) err("src coordinates");
    if (h.rt.vnet != VNET_REQ) err("vnet");
    if (h.rt.mcast) err("mcast set");
    // Header protection (error-protection document): hpar even over the routing bits, tpar over
    // the rest of the request header.
    if (^h[bsn_pkg::ROUTE_HDR_W-1:0] !== 1'b0) err("hpar wrong");
    if (^{h[bsn_pkg::HDR_W-1:bsn_pkg::ROUTE_HDR_W]} !== 1'b0) err("tpar wrong");
    if (h.rt.qos != h.axqos[3:2]) err("qos level differs from AxQOS[3:2]");
    if (h.txn.rsvd != '0 || h.rsvd != '0) err("reserved header bits set");
    if (h.rt.pkt_type != PKT_RD_REQ && h.rt.pkt_type != PKT_WR_REQ) err("packet type");
    if (vc > 1) err("request on a response VC");
  endtask

  // Apply one write beat to the memory (lanes by strobe).
  task automatic apply_beat(longint unsigned a, logic [FLIT_W-1:0] d, logic [Bytes-1:0] s);
    longint unsigned base;
    base = (a / Bytes) * Bytes;
    for (int b = 0; b < Bytes; b++) begin
      if (s[b]) mem[base+b] = d[8*b+:8];
    end
  endtask

  task automatic build_rsp(pkt_t p);
    rsp_t     r;
    rsp_hdr_t rh;
    flit_t    f;
    rh             = '0;
    rh.rt.pkt_type = (p.hdr.rt.pkt_type == PKT_RD_REQ) ? PKT_RD_RSP : PKT_WR_RSP;
    rh.rt.vnet     = VNET_RSP;
    rh.rt.qos      = p.hdr.rt.qos;
    rh.rt.dst_x    = p.hdr.rt.src_x;
    rh.rt.dst_y    = p.hdr.rt.src_y;
    rh.rt.src_x    = p.hdr.rt.dst_x;
    rh.rt.src_y    = p.hdr.rt.dst_y;
    rh.rt.route    = PORT_L;
    rh.txn         = p.hdr.txn;
    rh.beat_ofs    = '0;
    rh.resp        = RESP_OKAY;
    // Header protection of the response (error-protection document): tpar even over bits
    // [63:24] (the copied request tpar dropped first), hpar even over the routing bits.
    rh.txn.tpar    = 1'b0;
    rh.txn.tpar    = ^rh[RSP_HDR_USED_W-1:ROUTE_HDR_W];
    rh.rt.hpar     = ^rh[ROUTE_HDR_W-2:0];
    f.data         = '0;
    f.data[63:0]   = rh[63:0];
    f.side         = '0;
    if (p.hdr.rt.pkt_type == PKT_RD_REQ) begin
      f.ftype = FLIT_HEAD;
      r.flits.push_back(f);
      for (int i = 0; i <= int'(p.hdr.len); i++) begin
        longint unsigned a;
        longint unsigned base;
        a    = beat_addr(p.hdr.addr, p.hdr.size, p.hdr.len, p.hdr.burst, i);
        base = (a / Bytes) * Bytes;
        for (int b = 0; b < Bytes; b++) f.data[8*b+:8] = mem_rd(base + b);
        f.side  = '0;
        f.ftype = (i == int'(p.hdr.len)) ? FLIT_TAIL : FLIT_BODY;
        r.flits.push_back(f);
      end
    end else begin
      if (p.data.size() != int'(p.hdr.len) + 1) err("write packet beat count");
      for (int i = 0; i < p.data.size(); i++) begin
        apply_beat(beat_addr(p.hdr.addr, p.hdr.size, p.hdr.len, p.hdr.burst, i), p.data[i],
                   p.strb[i]);
      end
      f.ftype = FLIT_HEAD_TAIL;
      r.flits.push_back(f);
    end
    r.ready_cycle = cycle + 1 + $urandom_range(rsp_delay_max, 0);
    pend.push_back(r);
  endtask

  // Request receiver
  always @(posedge clk) begin
    if (rst) begin
      for (int v = 0; v < 2; v++) begin
        rx_busy[v]    = 0;
        rx_hdr_cnt[v] = 0;
        occ[v]        = 0;
      end
      crd_due.delete();
      crd_vc_q.delete();
      req.crd_valid <= 1'b0;
      req.crd_vc    <= '0;
    end else begin
      // credit return: at most one per cycle, in arrival order
      req.crd_valid <= 1'b0;
      if (crd_due.size() > 0 && crd_due[0] <= cycle) begin
        void'(crd_due.pop_front());
        req.crd_valid <= 1'b1;
        req.crd_vc    <= vc_t'(crd_vc_q[0]);
        occ[crd_vc_q[0]]--;
        void'(crd_vc_q.pop_front());
      end
      if (req.valid) begin
        int v;
        v = int'(req.vc);
        if (v > 1) err("flit on a response VC");
        else begin
          occ[v]++;
          if (occ[v] > int'(VC_DEPTH)) err($sformatf("VC %0d overflow: flit without credit", v));
          crd_due.push_back(cycle + $urandom_range(crd_delay_max, 0));
          crd_vc_q.push_back(v);
          if (flit_is_head(req.ftype)) begin
            if (rx_busy[v]) err("head flit inside a packet on the same VC");
            rx_busy[v]                 = 1;
            rx_hdr_cnt[v]              = 1;
            rx_hdr_bits[v]             = '0;
            rx_hdr_bits[v][FLIT_W-1:0] = req.data;
            rx_pkt[v].data.delete();
            rx_pkt[v].strb.delete();
            rx_pkt[v].cycle = cycle;
            if (req.side != '0) err("header flit with non-zero sideband");
          end else if (!rx_busy[v]) begin
            err("body or tail flit outside a packet");
          end else if (rx_hdr_cnt[v] < int'(HdrFlits)) begin
            rx_hdr_bits[v][HDR_W-1-:FLIT_W] = req.data;
            rx_hdr_cnt[v]++;
            if (req.side != '0) err("header flit with non-zero sideband");
          end else begin
            rx_pkt[v].data.push_back(req.data);
            rx_pkt[v].strb.push_back(req.side);
          end
          if (rx_busy[v] && rx_hdr_cnt[v] == int'(HdrFlits) && (flit_is_head(
                  req.ftype
              ) || rx_pkt[v].data.size() == 0)) begin
            rx_pkt[v].hdr = req_hdr_t'(rx_hdr_bits[v]);
          end
          if (flit_is_tail(req.ftype) && rx_busy[v]) begin
            req_hdr_t h;
            h             = req_hdr_t'(rx_hdr_bits[v]);
            rx_pkt[v].hdr = h;
            rx_busy[v]    = 0;
            check_hdr(h, v);
            if (h.rt.pkt_type == PKT_RD_REQ && rx_pkt[v].data.size() != 0)
              err("read request with data flits");
            if (rx_hdr_cnt[v] != int'(HdrFlits)) err("packet shorter than its header");
            log_q.push_back(rx_pkt[v]);
            pkts_rx++;
            build_rsp(rx_pkt[v]);
          end
        end
      end
    end
  end

  // Response transmitter: per response VC one packet in progress; one flit per cycle.
  always @(posedge clk) begin
    if (rst) begin
      tx_crd[0]  = int'(VC_DEPTH);
      tx_crd[1]  = int'(VC_DEPTH);
      tx_busy[0] = 0;
      tx_busy[1] = 0;
      tx_rr      = 0;
      pend.delete();
      rsp.valid <= 1'b0;
      rsp.ftype <= FLIT_BODY;
      rsp.vc    <= '0;
      rsp.data  <= '0;
      rsp.side  <= '0;
    end else begin
      bit sent;
      if (rsp.crd_valid) begin
        if (rsp.crd_vc != VC_RSP_ESCAPE && rsp.crd_vc != VC_RSP_ADAPTIVE)
          err("response credit on a request VC");
        else tx_crd[rsp.crd_vc-VC_RSP_ESCAPE]++;
      end
      // start new packets
      for (int v = 0; v < 2; v++) begin
        if (!tx_busy[v] && pend.size() > 0 && !rsp_hold && $urandom_range(1, 0) == 1) begin
          int k;
          k = rsp_shuffle ? $urandom_range(pend.size() - 1, 0) : 0;
          if (pend[k].ready_cycle <= cycle) begin
            tx_cur[v] = pend[k];
            pend.delete(k);
            tx_busy[v] = 1;
          end
        end
      end
      rsp.valid <= 1'b0;
      sent = 0;
      for (int j = 0; j < 2 && !sent; j++) begin
        int v;
        v = (tx_rr + j) % 2;
        if (tx_busy[v] && tx_crd[v] > 0) begin
          flit_t f;
          f = tx_cur[v].flits.pop_front();
          rsp.valid <= 1'b1;
          rsp.ftype <= f.ftype;
          rsp.vc    <= vc_t'(VC_RSP_ESCAPE + v);
          rsp.data  <= f.data;
          rsp.side  <= f.side;
          tx_crd[v]--;
          if (tx_cur[v].flits.size() == 0) tx_busy[v] = 0;
          sent  = 1;
          tx_rr = v + 1;
        end
      end
    end
  end

endmodule
