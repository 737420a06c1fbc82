// bsn_route_model: the routing function R(C, D, M) of both networks with a fault map M and the
// VC rule of node bypass, written from the router specification (section "Node bypass and
// fault-aware routing"), independently of the router's RTL.
// - Supported maps: empty, or exactly one failed router F (supported()); B is F's bypass
//   neighbour (circle topology: concentric rings, counter-clockwise), bp the port of B toward F.
// - Step 1: a packet for node F is delivered to F's NI on B's port bp; F's NI injects on bp.
// - Step 2: XY toward D' (B for D = F), with the X-phase rules 4a (stay one column short of F's
//   column and pass F in Y) and 4b (step off F's row: toward D'.y, on F's row N unless F is in
//   the top row) and the Y-phase rule 5 (one column aside: E unless F is in the east column).
// - VC rule while M is applied: requests start on VC 0, responses on VC 2; a head that entered
//   on N or S (not a bypass port) and turns E or W moves to VC 1 (VC 3); every other head keeps
//   its VC. With M empty a request keeps its VC and the response escape VC routes XY.
// path() walks a packet from its source NI to its destination NI and reports a hop into a failed
// router, a hop off the mesh, or a loop, as an error string.
// Multicast (multicast specification, router: replication along the XY tree), map empty: the
// branch partition of a destination set at a router (mcast_branch, mcast_ports) and the whole
// replication tree from a source (mcast_tree).
class bsn_route_model;
  int unsigned        mesh_x;
  int unsigned        mesh_y;
  int unsigned        num_nodes;
  int unsigned        byp_nbr    [];  // bypass neighbour of each node (configuration's node table)
  bit                 failed     [];  // the fault map in force
  // A map written to the fabric and not yet applied: the checkers take it on the first head
  // that only it explains (expect_map()).
  bit          [63:0] next_map;
  bit                 next_valid;

  function new(int unsigned mesh_x, int unsigned mesh_y, int unsigned byp_nbr[]);
    this.mesh_x    = mesh_x;
    this.mesh_y    = mesh_y;
    this.num_nodes = mesh_x * mesh_y;
    this.byp_nbr   = byp_nbr;
    failed         = new[num_nodes];
    foreach (failed[n]) failed[n] = 1'b0;
  endfunction

  // The model of a shipped configuration. The bypass neighbours come from the specification's
  // assignment rule (ring_nbr); check_nbr_rule() compares the configuration's column with it.
  static function bsn_route_model ring(int unsigned mx, int unsigned my);
    int unsigned nbr[] = new[mx * my];
    foreach (nbr[n]) nbr[n] = ring_nbr(mx, my, n);
    ring = new(mx, my, nbr);
  endfunction

  static function bsn_route_model server_mesh();
    return ring(bsn_cfg_server_mesh_pkg::MESH_X, bsn_cfg_server_mesh_pkg::MESH_Y);
  endfunction

  static function bsn_route_model edge_pair();
    return ring(bsn_cfg_edge_pair_pkg::MESH_X, bsn_cfg_edge_pair_pkg::MESH_Y);
  endfunction

  // The bypass neighbour of node n by the circle topology: on its ring r (distance to the mesh
  // edge), the next node counter-clockwise: east along the ring's bottom row, north up its east
  // column, west along its top row, south down its west column.
  static function int unsigned ring_nbr(int unsigned mx, int unsigned my, int unsigned n);
    int x = int'(n % mx);
    int y = int'(n / mx);
    int r = x;
    if (y < r) r = y;
    if (int'(mx) - 1 - x < r) r = int'(mx) - 1 - x;
    if (int'(my) - 1 - y < r) r = int'(my) - 1 - y;
    if (y == r && x < int'(mx) - 1 - r) return n + 1;
    if (x == int'(mx) - 1 - r && y < int'(my) - 1 - r) return n + mx;
    if (y == int'(my) - 1 - r && x > r) return n - 1;
    return n - mx;
  endfunction

  // The configuration's bypass neighbours (nbr[n], from its node table) against the rule.
  function int unsigned check_nbr_rule(string who, int unsigned nbr[]);
    int unsigned e = 0;
    foreach (nbr[n])
    if (nbr[n] != ring_nbr(mesh_x, mesh_y, n)) begin
      e++;
      $display("ERROR %s: node %0d has bypass neighbour %0d, the circle topology gives %0d", who,
               n, nbr[n], ring_nbr(mesh_x, mesh_y, n));
    end
    return e;
  endfunction

  // A fault map the register block accepts: no bit at or above the number of nodes, at most one
  // bit set (the specification's limit: one failed router).
  function bit supported(bit [63:0] map);
    int unsigned n_failed = 0;
    for (int unsigned n = 0; n < 64; n++) begin
      if (!map[n]) continue;
      if (n >= num_nodes) return 1'b0;
      n_failed++;
    end
    return n_failed <= 1;
  endfunction

  function void set_map(bit [63:0] map);
    foreach (failed[n]) failed[n] = map[n];
  endfunction

  function void expect_map(bit [63:0] map);
    next_map   = map;
    next_valid = (map != get_map());
  endfunction

  function bit [63:0] get_map();
    bit [63:0] m = '0;
    foreach (failed[n]) m[n] = failed[n];
    return m;
  endfunction

  function bit any_failed();
    foreach (failed[n]) if (failed[n]) return 1'b1;
    return 1'b0;
  endfunction

  // The failed router (-1: none; the model holds supported maps only).
  function int failed_node();
    foreach (failed[n]) if (failed[n]) return n;
    return -1;
  endfunction

  // The fault configuration that the routers and NIs receive for the map in force (router
  // document, fault configuration inputs): on, the failed router F, its bypass neighbour B, the
  // port of B that faces F, the off-row side of rule 4b (north unless F is in the top row) and
  // the column-aside side of rule 5 (east unless F is in the east column); zero with no map.
  function byp_cfg_t fault_cfg();
    byp_cfg_t c = '0;
    int       f = failed_node();
    if (f < 0) return c;
    c.on     = 1'b1;
    c.fx     = coord_t'(node_x(f));
    c.fy     = coord_t'(node_y(f));
    c.bx     = coord_t'(node_x(byp_nbr[f]));
    c.by     = coord_t'(node_y(byp_nbr[f]));
    c.bp     = port_toward(byp_nbr[f], f);
    c.side_n = node_y(f) < int'(mesh_y) - 1;
    c.side_e = node_x(f) < int'(mesh_x) - 1;
    return c;
  endfunction

  // ---- Geometry ---------------------------------------------------------------------------------
  function int node_x(int unsigned n);
    return int'(n % mesh_x);
  endfunction

  function int node_y(int unsigned n);
    return int'(n / mesh_x);
  endfunction

  function int node_at(int x, int y);
    if (x < 0 || y < 0 || x >= int'(mesh_x) || y >= int'(mesh_y)) return -1;
    return y * int'(mesh_x) + x;
  endfunction

  // The router reached from router n through port p (-1: off the mesh or the local port).
  function int next_node(int unsigned n, port_e p);
    case (p)
      PORT_E:  return node_at(node_x(n) + 1, node_y(n));
      PORT_W:  return node_at(node_x(n) - 1, node_y(n));
      PORT_N:  return node_at(node_x(n), node_y(n) + 1);
      PORT_S:  return node_at(node_x(n), node_y(n) - 1);
      default: return -1;
    endcase
  endfunction

  static function port_e opposite(port_e p);
    case (p)
      PORT_E:  return PORT_W;
      PORT_W:  return PORT_E;
      PORT_N:  return PORT_S;
      PORT_S:  return PORT_N;
      default: return PORT_L;
    endcase
  endfunction

  // The port of router a toward the adjacent router b (PORT_L if they are not adjacent).
  function port_e port_toward(int unsigned a, int unsigned b);
    for (int p = 1; p < NUM_PORTS; p++) if (next_node(a, port_e'(p)) == int'(b)) return port_e'(p);
    return PORT_L;
  endfunction

  function bit adjacent(int unsigned a, int unsigned b);
    return a != b && port_toward(a, b) != PORT_L;
  endfunction

  // ---- Step 1: the router that serves the NIs of node n, and the port they are on ------------
  function int unsigned serving(int unsigned n);
    return failed[n] ? byp_nbr[n] : n;
  endfunction

  function port_e ni_port(int unsigned n);
    return failed[n] ? port_toward(byp_nbr[n], n) : PORT_L;
  endfunction

  // Port p of router cur is the bypass port (it faces the failed router, whose NI it serves).
  function bit is_bypass_port(int unsigned cur, port_e p);
    int n = next_node(cur, p);
    return p != PORT_L && n >= 0 && failed[n] && byp_nbr[n] == cur;
  endfunction

  // Port p of router cur leads into a failed router.
  function bit enters_failed(int unsigned cur, port_e p);
    int n = next_node(cur, p);
    return n >= 0 && failed[n];
  endfunction

  function port_e xy_port(int unsigned cur, int unsigned tgt);
    if (node_x(tgt) > node_x(cur)) return PORT_E;
    if (node_x(tgt) < node_x(cur)) return PORT_W;
    if (node_y(tgt) > node_y(cur)) return PORT_N;
    if (node_y(tgt) < node_y(cur)) return PORT_S;
    return PORT_L;
  endfunction

  // a strictly between b and c.
  static function bit between(int a, int b, int c);
    return (b < a && a < c) || (c < a && a < b);
  endfunction

  // ---- Step 2: R(C, D, M), the output port at router cur of a head for node dst --------------
  function port_e route(int unsigned cur, int unsigned dst);
    int          f = failed_node();
    int unsigned d;
    port_e       p;
    int          fx;
    int          fy;
    int          cy;
    int          dy;
    bit          col_cross;
    if (f < 0) return xy_port(cur, dst);
    fx = node_x(f);
    fy = node_y(f);
    // Rules 1 and 2: destination replacement, and delivery.
    d  = serving(dst);
    if (cur == d) return ni_port(dst);
    p  = xy_port(cur, d);
    cy = node_y(cur);
    dy = node_y(d);
    if (p == PORT_E || p == PORT_W) begin
      // Rule 4a: the next router is in F's column, so is D', and F lies on the Y run ahead:
      // stay one column short and pass F in the Y dimension.
      col_cross = node_x(next_node(cur, p)) == fx && node_x(d) == fx;
      if (col_cross && (cy == fy || between(fy, cy, dy))) return (dy > cy) ? PORT_N : PORT_S;
      // Rule 4b: the next router is F: step off F's row.
      if (next_node(cur, p) == f) begin
        if (dy > fy) return PORT_N;
        if (dy < fy) return PORT_S;
        return (fy < int'(mesh_y) - 1) ? PORT_N : PORT_S;
      end
      return p;
    end
    // Rule 5: Y phase in F's column with F ahead: one column aside.
    if (node_x(cur) == fx && between(fy, cy, dy)) return (fx < int'(mesh_x) - 1) ? PORT_E : PORT_W;
    return p;
  endfunction

  // The first-hop route field and injection VC of a packet of the NI of node src for node dst
  // (NI documents, first-hop route under node bypass) under map, the map in force left as it was.
  function void first_hop(bit [63:0] map, int unsigned src, int unsigned dst, vc_t vc0,
                          output port_e r, output vc_t v);
    bit [63:0] old = get_map();
    set_map(map);
    r = route(serving(src), dst);
    v = inject_vc(vc0);
    set_map(old);
  endfunction

  // The VC of a head at its output: in_vc on input port in_p of router cur, leaving on out_p.
  // With M applied a Y-to-X turn (in on N or S that is not a bypass port, out on E or W) moves
  // a layer-0 head to layer 1; every other head keeps its VC.
  function vc_t out_vc(int unsigned cur, port_e in_p, vc_t in_vc, port_e out_p);
    bit y_in = (in_p == PORT_N || in_p == PORT_S) && !is_bypass_port(cur, in_p);
    bit x_out = (out_p == PORT_E || out_p == PORT_W);
    if (!any_failed() || !(y_in && x_out)) return in_vc;
    if (in_vc == VC_REQ_NORMAL) return VC_REQ_HIGH;
    if (in_vc == VC_RSP_ESCAPE) return VC_RSP_ADAPTIVE;
    return in_vc;
  endfunction

  // The VC a head is injected on: with M applied VC 0 (request) or VC 2 (response); with M
  // empty the VC the NI chose (vc0).
  function vc_t inject_vc(vc_t vc0);
    if (!any_failed()) return vc0;
    return (vc0 < vc_t'(VCS_PER_VNET)) ? VC_REQ_NORMAL : VC_RSP_ESCAPE;
  endfunction

  // ---- Whole paths ------------------------------------------------------------------------------
  // Longest path the walk accepts before it reports a loop.
  function int unsigned max_hops();
    return 2 * num_nodes;
  endfunction

  // The path from the NIs of src to the NIs of dst of a head injected on VC vc0; why is empty
  // when the path is legal, else it says what is wrong (the hops up to the fault are kept).
  function void path(int unsigned src, int unsigned dst, vc_t vc0, output route_hop_t hops[$],
                     output string why);
    int unsigned cur = serving(src);
    port_e       in_p = ni_port(src);
    vc_t         vc = inject_vc(vc0);
    hops.delete();
    why = "";
    if (failed[cur]) begin
      why = $sformatf("node %0d is served by the failed router %0d", src, cur);
      return;
    end
    forever begin
      route_hop_t h;
      int         nxt;
      h.node     = cur;
      h.in_port  = in_p;
      h.in_vc    = vc;
      h.out_port = route(cur, dst);
      h.out_vc   = out_vc(cur, in_p, vc, h.out_port);
      hops.push_back(h);
      if (cur == serving(dst) && h.out_port == ni_port(dst)) return;
      if (h.out_port == PORT_L) begin
        why = $sformatf("router %0d delivers a packet for node %0d to its own NI", cur, dst);
        return;
      end
      if (h.out_port == in_p) begin
        why = $sformatf("router %0d turns a packet for node %0d back on %s", cur, dst, in_p.name());
        return;
      end
      nxt = next_node(cur, h.out_port);
      if (nxt < 0) begin
        why = $sformatf("router %0d sends a packet for node %0d off the mesh (%s)", cur, dst,
                        h.out_port.name());
        return;
      end
      if (failed[nxt]) begin
        why = $sformatf("router %0d sends a packet for node %0d into the failed router %0d", cur,
                        dst, nxt);
        return;
      end
      if (hops.size() >= max_hops()) begin
        why = $sformatf("path from node %0d to node %0d longer than %0d hops (a loop)", src, dst,
                        max_hops());
        return;
      end
      in_p = opposite(h.out_port);
      vc   = h.out_vc;
      cur  = nxt;
    end
  endfunction

  static function string path_str(route_hop_t hops[$]);
    string s = "";
    foreach (hops[k])
    s = {
      s,
      $sformatf(
          "%0d:%s>%s/%0d ",
          hops[k].node,
          hops[k].in_port.name(),
          hops[k].out_port.name(),
          hops[k].out_vc
      )
    };
    return s;
  endfunction

  // ---- Multicast: replication along the XY tree (multicast specification, router) -----------
  // With the fault map empty (no multicast packet meets a detour), destination n of a
  // multicast set leaves router cur through xy_port(cur, n); the branch mask of port p is the
  // part of the set that leaves through p, and the port set holds the ports of non-empty branch
  // masks. Written from the specification, independently of the RTL's branch functions.
  function bit [63:0] mcast_branch(int unsigned cur, port_e p, bit [63:0] mask);
    bit [63:0] m = '0;
    for (int unsigned n = 0; n < num_nodes; n++) m[n] = mask[n] && (xy_port(cur, n) == p);
    return m;
  endfunction

  function bit [NUM_PORTS-1:0] mcast_ports(int unsigned cur, bit [63:0] mask);
    bit [NUM_PORTS-1:0] ps = '0;
    for (int p = 0; p < NUM_PORTS; p++) ps[p] = mcast_branch(cur, port_e'(p), mask) != '0;
    return ps;
  endfunction

  // The replication tree of a multicast packet that node src's NI injects on request VC vc0
  // with destination set mask: one hop per branch (the router, the port the packet came in on,
  // the port of the branch; the VC is kept), the branch mask it carries, and the index of the
  // hop that fed the router (-1 for the source router). Branches are visited breadth first;
  // a branch through a port off the mesh is an error (why).
  function void mcast_tree(int unsigned src, bit [63:0] mask, vc_t vc0, output route_hop_t hops[$],
                           output bit [63:0] branch[$], output int parent[$], output string why);
    int unsigned        at   [$];
    port_e              in_p [$];
    bit          [63:0] carry[$];
    int                 from [$];
    why = "";
    hops.delete();
    branch.delete();
    parent.delete();
    at.push_back(src);
    in_p.push_back(PORT_L);
    carry.push_back(mask);
    from.push_back(-1);
    while (at.size() != 0) begin
      int unsigned        cur = at.pop_front();
      port_e              ip = in_p.pop_front();
      bit          [63:0] m = carry.pop_front();
      int                 f = from.pop_front();
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit         [63:0] b = mcast_branch(cur, port_e'(p), m);
        route_hop_t        h;
        if (b == '0) continue;
        h.node     = cur;
        h.in_port  = ip;
        h.in_vc    = vc0;
        h.out_port = port_e'(p);
        h.out_vc   = vc0;
        hops.push_back(h);
        branch.push_back(b);
        parent.push_back(f);
        if (port_e'(p) == PORT_L) continue;
        if (next_node(cur, port_e'(p)) < 0) begin
          why = $sformatf("branch off the mesh at router %0d port %0d", cur, p);
          return;
        end
        at.push_back(next_node(cur, port_e'(p)));
        in_p.push_back(opposite(port_e'(p)));
        carry.push_back(b);
        from.push_back(hops.size() - 1);
      end
    end
  endfunction
endclass
