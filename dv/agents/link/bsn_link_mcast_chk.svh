// bsn_link_mcast_listener: receiver of the multicast checker's events (the top-level coverage).
// on_branches: the last branch of a multicast packet left router node; ports is the set of
// ports it left on. on_delivery: a copy (multicast, or a unicast copy of an unrolled multicast)
// was delivered toward the invalidation NI of node.
virtual class bsn_link_mcast_listener;
  virtual function void on_branches(int unsigned node, logic [NUM_PORTS-1:0] ports);
  endfunction

  virtual function void on_delivery(int unsigned node, bit unicast);
  endfunction
endclass

// bsn_link_mcast_chk: multicast replication checker of the request-network routers, fed by the
// per-hop checker (bsn_link_hop_chk) with every multicast head that enters or leaves a router.
// Function (multicast specification, router replication along the XY tree), with the branch
// partition computed here from the node coordinates, apart from the design's functions: a
// multicast head entering router (x,y) is on a request VC with vnet 0, route field zero, a
// valid hpar, a non-empty destination set of nodes of the mesh, and as its port set the XY
// ports of its destinations at (x,y). It leaves once on each port of that set and on no other,
// on the VC it came in on; each copy carries the destinations XY routing sends through that
// port, the port set at the neighbour through it (zero on the local port), a valid hpar, tpar
// corrected for the new destination set (the bits above the routing fields keep the parity they
// entered with), and every other header bit unchanged. A copy on the local port is the delivery to the router's
// node, its only destination. Counts: copies delivered per node, multicast and (while the
// initiator NIs unroll under a fault map) unicast writes delivered to a node of inv_mask;
// packets per branch count. A router's reset drops its heads in flight.
// Latency and handshakes: none (called by the hop checker in the flit's cycle).
class bsn_link_mcast_chk;
  // Header bit positions (multicast specification, multicast packet).
  localparam int unsigned PORTS_LSB = 10;
  localparam int unsigned HPAR_BIT = 23;
  localparam int unsigned MCAST_BIT = 22;
  localparam int unsigned MASK_LSB = 40;
  localparam int unsigned MASK_W = 16;
  localparam int unsigned OFS_LSB = 56;
  localparam int unsigned LEN_LSB = 62;
  localparam int unsigned TPAR_BIT = 35;
  localparam int unsigned TXN_LSB = 24;  // the bits above the routing fields, to bit 63

  typedef logic [MAX_FLIT_W+NODE_W-1:0] mkey_t;
  typedef struct {
    port_e                in_port;
    vc_t                  in_vc;
    logic [NUM_PORTS-1:0] left;     // ports still to be served
    logic [NUM_PORTS-1:0] ports;    // the whole port set
    logic [MASK_W-1:0]    mask;     // the destination set it entered with
    logic                 upar;     // parity of its bits 63:24 (tpar included) as it entered
    longint               cycle;
  } mrec_t;

  int unsigned mesh_x = 4;
  int unsigned mesh_y = 4;
  logic [MASK_W-1:0] inv_mask = '0;  // nodes with an invalidation port (set by the environment)
  mrec_t pend[mkey_t][$];
  longint unsigned n_heads_in;
  longint unsigned n_heads_out;
  int unsigned deliveries[int unsigned];  // multicast copies delivered per node
  int unsigned uni_copies[int unsigned];  // unicast copies delivered per invalidation node
  int unsigned branch_hist[int unsigned];  // packets per number of branches at a router
  bsn_link_mcast_listener listeners[$];

  // ---- Branch partition (independent of the RTL package) ----
  // The XY output port at (cx,cy) toward node n: x first, then y.
  function port_e xy_port(int cx, int cy, int unsigned n);
    int dx = int'(n % mesh_x);
    int dy = int'(n / mesh_x);
    if (dx > cx) return PORT_E;
    if (dx < cx) return PORT_W;
    if (dy > cy) return PORT_N;
    if (dy < cy) return PORT_S;
    return PORT_L;
  endfunction

  // Destinations of mask that leave (cx,cy) through port p.
  function logic [MASK_W-1:0] branch(int cx, int cy, port_e p, logic [MASK_W-1:0] mask);
    logic [MASK_W-1:0] m = '0;
    for (int unsigned n = 0; n < mesh_x * mesh_y && n < MASK_W; n++)
    if (mask[n] && xy_port(cx, cy, n) == p) m[n] = 1'b1;
    return m;
  endfunction

  // Ports of (cx,cy) with a non-empty branch of mask.
  function logic [NUM_PORTS-1:0] port_set(int cx, int cy, logic [MASK_W-1:0] mask);
    logic [NUM_PORTS-1:0] s = '0;
    for (int p = 0; p < NUM_PORTS; p++) if (branch(cx, cy, port_e'(p), mask) != 0) s[p] = 1'b1;
    return s;
  endfunction

  static function int nbr_x(int cx, port_e p);
    return (p == PORT_E) ? cx + 1 : (p == PORT_W) ? cx - 1 : cx;
  endfunction

  static function int nbr_y(int cy, port_e p);
    return (p == PORT_N) ? cy + 1 : (p == PORT_S) ? cy - 1 : cy;
  endfunction

  static function logic [NUM_PORTS-1:0] get_ports(flit_data_t d);
    return d[PORTS_LSB+:NUM_PORTS];
  endfunction

  static function logic [MASK_W-1:0] get_mask(flit_data_t d);
    return d[MASK_LSB+:MASK_W];
  endfunction

  static function bit hpar_ok(flit_data_t d);
    return (^d[HPAR_BIT-1:0]) == d[HPAR_BIT];
  endfunction

  static function logic upper_par(flit_data_t d);
    return ^d[63:TXN_LSB];
  endfunction

  // Key of a head at node: every header bit but the port set, the destination set, hpar and
  // tpar.
  function mkey_t key(int x, int y, flit_data_t d);
    d[PORTS_LSB+:NUM_PORTS] = '0;
    d[MASK_LSB+:MASK_W]     = '0;
    d[HPAR_BIT]             = 1'b0;
    d[TPAR_BIT]             = 1'b0;
    return {NODE_W'(y * int'(mesh_x) + x), d};
  endfunction

  static function string ports_str(logic [NUM_PORTS-1:0] m);
    string s = "";
    for (int p = 0; p < NUM_PORTS; p++) if (m[p]) s = {s, (s == "") ? "" : ",", port_name(p)};
    return (s == "") ? "none" : s;
  endfunction

  protected function void err(int x, int y, string msg);
    tb_error($sformatf("router (%0d,%0d) multicast: %s", x, y, msg));
  endfunction

  // ---- Events ----
  function void on_in_head(int x, int y, port_e p, vc_t vc, flit_data_t d, longint cycle);
    route_hdr_t                 rt = get_hdr(d);
    logic       [   MASK_W-1:0] m = get_mask(d);
    logic       [NUM_PORTS-1:0] exp = port_set(x, y, m);
    mrec_t                      r;
    n_heads_in++;
    if (vc >= VCS_PER_VNET || rt.vnet != VNET_REQ)
      err(x, y, $sformatf("head in on %s VC %0d with vnet %0d", p.name(), vc, rt.vnet));
    if (rt.route != PORT_L) err(x, y, $sformatf("head in with route field %0d", rt.route));
    if (!hpar_ok(d))
      err(x, y, $sformatf("head in on %s with a wrong hpar: %016h", p.name(), d[63:0]));
    if (m == 0) err(x, y, $sformatf("head in on %s with an empty destination set", p.name()));
    if ((m >> (mesh_x * mesh_y)) != 0)
      err(x, y, $sformatf("destination set %04h names nodes outside the mesh", m));
    if (get_ports(d) != exp)
      err(x, y, $sformatf(
          "head in on %s, destinations %04h: port set %s, their XY ports are %s",
          p.name(),
          m,
          ports_str(
              get_ports(d)
          ),
          ports_str(
              exp
          )
          ));
    r.in_port = p;
    r.in_vc   = vc;
    r.ports   = exp;
    r.left    = exp;
    r.mask    = m;
    r.upar    = upper_par(d);
    r.cycle   = cycle;
    pend[key(x, y, d)].push_back(r);
  endfunction

  function void on_out_head(int x, int y, port_e q, vc_t vc, flit_data_t d, longint cycle);
    mkey_t                       k = key(x, y, d);
    route_hdr_t                  rt = get_hdr(d);
    logic        [   MASK_W-1:0] m = get_mask(d);
    int                          hit = -1;
    mrec_t                       r;
    logic        [   MASK_W-1:0] exp_m;
    logic        [NUM_PORTS-1:0] exp_ps;
    int unsigned                 node = y * int'(mesh_x) + x;
    n_heads_out++;
    if (pend.exists(k))
      foreach (pend[k][i])
      if (pend[k][i].left[q]) begin
        hit = i;
        break;
      end
    if (hit < 0) begin
      err(x, y, $sformatf(
          "head left on %s (destinations %04h) that entered with no pending branch there: %016h",
          q.name(),
          m,
          d[63:0]
          ));
      return;
    end
    r      = pend[k][hit];
    // The branch's destinations: those of the packet's set (the entering head's) through q.
    exp_m  = branch(x, y, q, r.mask);
    exp_ps = (q == PORT_L) ? '0 : port_set(nbr_x(x, q), nbr_y(y, q), exp_m);
    if (m != exp_m)
      err(x, y, $sformatf("branch %s carries destinations %04h, expected %04h", q.name(), m, exp_m
          ));
    if (get_ports(d) != exp_ps)
      err(x, y, $sformatf(
          "branch %s carries port set %s, the next router's is %s",
          q.name(),
          ports_str(
              get_ports(d)
          ),
          ports_str(
              exp_ps
          )
          ));
    if (!hpar_ok(d)) err(x, y, $sformatf("branch %s with a wrong hpar: %016h", q.name(), d[63:0]));
    if (upper_par(d) != r.upar)
      err(x, y, $sformatf("branch %s with tpar not corrected for its set: %016h", q.name(), d[63:0]
          ));
    if (rt.route != PORT_L)
      err(x, y, $sformatf("branch %s with route field %0d", q.name(), rt.route));
    if (vc != r.in_vc)
      err(x, y, $sformatf("head in on VC %0d left %s on VC %0d", r.in_vc, q.name(), vc));
    if (q == r.in_port && q != PORT_L) err(x, y, $sformatf("branch turned back on %s", q.name()));
    if (q == PORT_L) begin
      if (m != MASK_W'(1) << node)
        err(x, y, $sformatf("local copy with destinations %04h, not node %0d alone", m, node));
      deliveries[node] = (deliveries.exists(node) ? deliveries[node] : 0) + 1;
      foreach (listeners[j]) listeners[j].on_delivery(node, 1'b0);
    end
    r.left[q] = 1'b0;
    if (r.left == 0) begin
      int unsigned nb = $countones(r.ports);
      branch_hist[nb] = (branch_hist.exists(nb) ? branch_hist[nb] : 0) + 1;
      foreach (listeners[j]) listeners[j].on_branches(node, r.ports);
      pend[k].delete(hit);
      if (pend[k].size() == 0) pend.delete(k);
    end else pend[k][hit] = r;
  endfunction

  // A unicast write delivered to node (the hop checker's delivery of a PKT_WR_REQ): a copy of an
  // unrolled multicast when the node has an invalidation port.
  function void on_unicast_delivery(int unsigned node, pkt_type_e t);
    if (t != PKT_WR_REQ || node >= MASK_W || !inv_mask[node]) return;
    uni_copies[node] = (uni_copies.exists(node) ? uni_copies[node] : 0) + 1;
    foreach (listeners[j]) listeners[j].on_delivery(node, 1'b1);
  endfunction

  function void reset_router(int x, int y);
    mkey_t drop                        [$];
    int    node = y * int'(mesh_x) + x;
    foreach (pend[k]) if (int'(k[MAX_FLIT_W+:NODE_W]) == node) drop.push_back(k);
    foreach (drop[i]) pend.delete(drop[i]);
  endfunction

  function int unsigned in_flight();
    int unsigned n = 0;
    foreach (pend[k]) n += pend[k].size();
    return n;
  endfunction

  function int unsigned copies_at(int unsigned node);
    return (deliveries.exists(node) ? deliveries[node] : 0) +
        (uni_copies.exists(node) ? uni_copies[node] : 0);
  endfunction

  function void final_check();
    foreach (pend[k])
    foreach (pend[k][i])
    tb_error($sformatf(
             "router node %0d multicast: head in on %s in cycle %0d never left on %s",
             int'(k[MAX_FLIT_W+:NODE_W]),
             pend[k][i].in_port.name(),
             pend[k][i].cycle,
             ports_str(
                 pend[k][i].left
             )
             ));
  endfunction
endclass
