// bsn_route_cdg: channel-dependency check of the fault-aware routing function of one mesh.
// Function: for one fault map, walks the path of every ordered pair of distinct nodes (their NIs;
// a failed node's NIs on its bypass neighbour's bypass port) with the reference model's routing
// function and VC rule (bsn_route_model), for every injection VC of each virtual network (with
// the map empty: request VC 0 and VC 1, the response escape VC 2; with a failed router the NIs
// inject on VC 0 and VC 2 and detour turns move heads to VC 1 and VC 3). It fails on a pair
// without a route (a hop off the mesh, a turn back, a loop), on a hop into a failed router, and
// on a cycle of a virtual network's channel dependency graph: a channel is (router, output
// port, VC), and a path that leaves router a on (p, v) and then router b on (q, w) makes
// (a, p, v) depend on (b, q, w); the channel into an NI (a local port, or the bypass port toward
// a failed router) is a sink. Per pair it also checks one port path for every injection VC and
// both networks (R depends on router, destination and map only), at most two hops beyond the
// minimal path from the first router to the replaced destination, at most one Y-to-X turn
// (where the VC changes layer; the exit on a bypass port into a bypassed NI, a sink, is not
// counted), the column-aside rule only at the first router, that no working
// router serves the NIs of more than two nodes, and, for the empty map, the XY path.
class bsn_route_cdg;
  string          name;
  bsn_route_model rm;
  int unsigned    errors;
  int unsigned    n_maps;
  int unsigned    n_paths;
  int unsigned    n_edges;
  int unsigned    n_turns;  // paths with a Y-to-X turn (a layer change)
  int unsigned    max_extra;  // most hops any path takes beyond the minimal path
  int unsigned    max_hops;

  function new(string name, bsn_route_model rm);
    this.name = name;
    this.rm   = rm;
  endfunction

  protected function void err(string msg);
    errors++;
    if (errors <= 40) $display("ERROR %s: %s", name, msg);
  endfunction

  function int unsigned chan(int unsigned node, port_e p, vc_t v);
    return (node * NUM_PORTS + int'(p)) * NUM_VCS + int'(v);
  endfunction

  function int unsigned manhattan(int unsigned a, int unsigned b);
    int dx = rm.node_x(a) - rm.node_x(b);
    int dy = rm.node_y(a) - rm.node_y(b);
    return int'((dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy));
  endfunction

  static function string ports_str(route_hop_t hops[$]);
    string s = "";
    foreach (hops[k]) s = {s, $sformatf("%0d.%s ", hops[k].node, hops[k].out_port.name())};
    return s;
  endfunction

  // Check the fault map map; returns the number of errors it found.
  function int unsigned check_map(bit [63:0] map);
    int unsigned nch = rm.num_nodes * NUM_PORTS * NUM_VCS;
    int unsigned e0 = errors;
    int unsigned load                                     [] = new[rm.num_nodes];
    string       pair_ports                               [int unsigned];
    rm.set_map(map);
    n_maps++;
    // Step 1: every failed router's NIs at a working adjacent neighbour, at most two per router.
    foreach (load[n]) load[n] = 0;
    for (int unsigned n = 0; n < rm.num_nodes; n++) begin
      int unsigned s = rm.serving(n);
      load[s]++;
      if (rm.failed[n] && (!rm.adjacent(n, s) || rm.failed[s]))
        err($sformatf("map %h: node %0d is bypassed to %0d, not a working neighbour", map, n, s));
    end
    foreach (load[n])
    if (load[n] > 2)
      err($sformatf("map %h: router %0d serves the NIs of %0d nodes", map, n, load[n]));
    for (int unsigned vn = 0; vn < NUM_VNETS; vn++) begin
      bit dep[int unsigned][int unsigned];
      for (int unsigned k = 0; k < VCS_PER_VNET; k++) begin
        vc_t v0 = vc_t'(vn * VCS_PER_VNET + k);
        // The adaptive VC of an empty map is not routed by R (Duato's escape argument).
        if (v0 == VC_RSP_ADAPTIVE) continue;
        for (int unsigned s = 0; s < rm.num_nodes; s++)
        for (int unsigned d = 0; d < rm.num_nodes; d++) begin
          if (s != d) check_pair(map, s, d, v0, dep, pair_ports);
        end
      end
      foreach (dep[a]) n_edges += dep[a].num();
      check_acyclic(map, vn, nch, dep);
    end
    return errors - e0;
  endfunction

  protected function void check_pair(bit [63:0] map, int unsigned s, int unsigned d, vc_t v0,
                                     ref bit dep[int unsigned][int unsigned],
                                     ref string pair_ports[int unsigned]);
    route_hop_t  hops                       [$];
    string       why;
    string       ps;
    int unsigned turns = 0;
    int unsigned minimal;
    int unsigned key = s * rm.num_nodes + d;
    rm.path(s, d, v0, hops, why);
    n_paths++;
    if (why != "") begin
      err($sformatf("map %h, VC %0d: %s (path %s)", map, v0, why, bsn_route_model::path_str(hops)));
      return;
    end
    ps = ports_str(hops);
    if (!pair_ports.exists(key)) pair_ports[key] = ps;
    else if (pair_ports[key] != ps)
      err($sformatf(
          "map %h: pair %0d -> %0d takes %s and, on VC %0d, %s", map, s, d, pair_ports[key], v0, ps
          ));
    minimal = manhattan(rm.serving(s), rm.serving(d));
    if (hops.size() - 1 > minimal + max_extra) max_extra = hops.size() - 1 - minimal;
    if (hops.size() - 1 > minimal + 2)
      err($sformatf(
          "map %h: pair %0d -> %0d takes %0d hops, the minimal path %0d: %s",
          map,
          s,
          d,
          hops.size() - 1,
          minimal,
          ps
          ));
    if (hops.size() > max_hops) max_hops = hops.size();
    if (map == 0) check_xy(s, d, hops);
    foreach (hops[k]) begin
      bit yx = (hops[k].in_port == PORT_N || hops[k].in_port == PORT_S) && !rm.is_bypass_port(
          hops[k].node, hops[k].in_port
      ) && (hops[k].out_port == PORT_E || hops[k].out_port == PORT_W);
      port_e xy = rm.xy_port(hops[k].node, rm.serving(d));
      // The exit on the bypass port into a bypassed NI (the last hop toward a failed node's
      // tile) changes the layer too but is a sink: the turn count leaves it out.
      bit byp_exit = (k + 1 == hops.size()) && rm.failed[d];
      if (yx && !byp_exit) turns++;
      // The column-aside rule (an X hop where XY is in the Y phase) only at the first router.
      if (map != 0 && k > 0 && (xy == PORT_N || xy == PORT_S) &&
          (hops[k].out_port == PORT_E || hops[k].out_port == PORT_W))
        err($sformatf(
            "map %h: pair %0d -> %0d steps aside at hop %0d: %s",
            map,
            s,
            d,
            k,
            bsn_route_model::path_str(
                hops
            )
            ));
      if (k + 1 < hops.size())
        dep[chan(
            hops[k].node, hops[k].out_port, hops[k].out_vc
        )][chan(
            hops[k+1].node, hops[k+1].out_port, hops[k+1].out_vc
        )] = 1'b1;
    end
    if (map != 0 && turns > 1)
      err($sformatf(
          "map %h: pair %0d -> %0d makes %0d Y-to-X turns: %s",
          map,
          s,
          d,
          turns,
          bsn_route_model::path_str(
              hops
          )
          ));
    if (turns != 0) n_turns++;
  endfunction

  // With no failed router every path is the XY path: x first, then y, then the local port.
  protected function void check_xy(int unsigned s, int unsigned d, route_hop_t hops[$]);
    int unsigned cur = s;
    foreach (hops[k]) begin
      port_e exp = rm.xy_port(cur, d);
      if (hops[k].node != cur || hops[k].out_port != exp) begin
        err($sformatf(
            "fault-free map: pair %0d -> %0d leaves router %0d on %s, XY is %s at %0d",
            s,
            d,
            hops[k].node,
            hops[k].out_port.name(),
            exp.name(),
            cur
            ));
        return;
      end
      if (exp != PORT_L) cur = rm.next_node(cur, exp);
    end
  endfunction

  // Kahn's algorithm over the channels of one class: what remains after peeling every channel
  // without a dependency left lies on or behind a cycle; one cycle is printed.
  protected function void check_acyclic(bit [63:0] map, int unsigned vn, int unsigned nch,
                                        bit dep[int unsigned][int unsigned]);
    int unsigned indeg    [] = new[nch];
    bit          gone     [] = new[nch];
    int unsigned q        [$            ];
    int unsigned left = 0;
    foreach (indeg[k]) indeg[k] = 0;
    foreach (dep[a]) foreach (dep[a][b]) indeg[b]++;
    foreach (indeg[k]) if (indeg[k] == 0) q.push_back(k);
    while (q.size() != 0) begin
      int unsigned a = q.pop_front();
      gone[a] = 1'b1;
      if (dep.exists(a))
        foreach (dep[a][b]) begin
          indeg[b]--;
          if (indeg[b] == 0) q.push_back(b);
        end
    end
    foreach (gone[k]) if (!gone[k]) left++;
    if (left != 0)
      err($sformatf(
          "map %h, %s network: cycle in the channel dependency graph: %s",
          map,
          vn == 0 ? "request" : "response",
          cycle_str(
              nch, dep, gone
          )
          ));
  endfunction

  // A cycle among the channels not peeled: walk remaining dependencies until a channel repeats.
  protected function string cycle_str(int unsigned nch, bit dep[int unsigned][int unsigned],
                                      bit gone[]);
    int unsigned seen   [int unsigned];
    int unsigned walk   [$];
    int          a = -1;
    string       s = "";
    foreach (gone[k]) if (!gone[k] && a < 0) a = k;
    while (a >= 0 && !seen.exists(
        a
    )) begin
      int nxt = -1;
      seen[a] = walk.size();
      walk.push_back(a);
      if (dep.exists(a)) foreach (dep[a][b]) if (!gone[b] && nxt < 0) nxt = b;
      a = nxt;
    end
    if (a < 0) return "(not found)";
    for (int k = seen[a]; k < walk.size(); k++) begin
      port_e p = port_e'((walk[k] / NUM_VCS) % NUM_PORTS);
      s = {
        s, $sformatf("%0d.%s/%0d ", walk[k] / (NUM_VCS * NUM_PORTS), p.name(), walk[k] % NUM_VCS)
      };
    end
    return s;
  endfunction
endclass
