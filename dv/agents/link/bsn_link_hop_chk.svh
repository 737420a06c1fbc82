// bsn_link_hop_chk: per-hop checker of the routers, fed by the flit monitor bound into every
// bsn_router (bsn_router_flit_mon); one instance for the whole simulation (get()).
// Function: for every head flit that leaves router (x,y) on port q it checks the output port
// against the routing rules of the router specification: a request, and a response on the
// escape VC 2, leave on the XY route at (x,y); a response on the adaptive VC 3 leaves on a
// productive (minimal) port, and on VC 3 when that port is not the XY port. It also checks that
// the head entered that router (matched on its head flit with the route field masked) with the
// XY route at (x,y) in its route field (or a route field naming a port not built there, which
// the route filter replaces), that no packet turns back the way it came, that its new
// route field is the XY route at the next router (PORT_L on the local port), and the VC rules (a
// request keeps its VC; a response on the escape VC stays on it, at this hop and, by packet id
// when record_paths is set, at every later hop). It records each router's head latency, per
// output VC of an inter-router port the interval from a flit on the link to its credit, the
// count of adaptive heads that left on a non-XY port or fell back to the escape VC, and, when
// record_paths is set, the path of every packet that reaches a local port, per source and
// destination. Reset of a router drops its state.
// With a routing model (rm, bsn_route_model) whose fault map has a failed router, the hop rules
// are those of node bypass (router specification, node bypass and fault-aware routing): every
// head, on every VC, leaves on R(C, D, M) and entered with it in its route field, its next
// route field is R at the next router, its VC follows the layer rule, and no flit leaves a
// router toward the failed router except a head for the bypassed NI (and its packet) on the
// bypass port of the bypass neighbour. A map announced with expect_map() (written, not yet
// applied) is taken on the first head that only it explains; after that the old map is wrong.
// Multicast heads (mcast set) are checked by the multicast checker mc (bsn_link_mcast_chk), which
// also counts the unicast writes delivered to the nodes of its invalidation-port set.
class bsn_link_hop_chk;
  typedef struct {
    port_e  in_port;
    vc_t    in_vc;
    port_e  in_route;
    longint cycle;
  } hop_t;
  typedef logic [MAX_FLIT_W+NODE_W-1:0] hop_key_t;

  static bsn_link_hop_chk inst;

  hop_t pend[hop_key_t][$];
  longint sent[int][$];  // key: node, port, VC
  longint unsigned link_flits[int];  // flits sent per key, cumulative
  int unsigned mesh_x = 4;
  int unsigned mesh_y = 4;

  longint unsigned heads;
  longint hop_lat_min = -1;
  longint hop_lat_max = -1;
  longint crd_int_min = -1;
  longint crd_int_max = -1;
  // Adaptive routing statistics: heads on VC 3 in, of them out on a non-XY port, of them out on
  // the escape VC 2.
  longint unsigned adaptive_heads;
  longint unsigned non_xy_heads;
  longint unsigned escape_heads;
  // Packets (by testbench packet id, with record_paths) seen on the escape VC at an earlier hop.
  bit escaped[int unsigned];
  // Paths: per packet the hops so far; per (source, destination) the paths taken and their
  // packet counts.
  bit record_paths = 1'b0;
  string path[int unsigned];
  int unsigned pair_paths[int][string];
  // Node bypass: the routing model and fault map, null before a test sets one (first-release
  // rules); heads checked under a failed router, flits seen on a port toward it.
  bsn_route_model_pkg::bsn_route_model rm;
  longint unsigned byp_heads;
  longint unsigned byp_deliveries;
  longint unsigned layer_turns;
  // Multicast heads go to their own checker (replication along the XY tree).
  bsn_link_mcast_chk mc = new();

  static function bsn_link_hop_chk get();
    if (inst == null) inst = new();
    return inst;
  endfunction

  // The routing model of the fabric under test (node bypass rules while its map has a failure).
  static function void set_model(bsn_route_model_pkg::bsn_route_model m);
    bsn_link_hop_chk h = get();
    h.rm = m;
  endfunction

  function void clear_stats();
    hop_lat_min = -1;
    hop_lat_max = -1;
    crd_int_min = -1;
    crd_int_max = -1;
  endfunction

  function hop_key_t key(int x, int y, flit_data_t d);
    return {NODE_W'(y * mesh_x + x), set_route(d, PORT_L)};
  endfunction

  function int crd_key(int x, int y, int port, vc_t vc);
    return ((y * mesh_x + x) * NUM_PORTS + port) * NUM_VCS + int'(vc);
  endfunction

  // Reset of router (x,y): drops its heads in flight and its credit tracking.
  function void reset_router(int x, int y);
    hop_key_t k;
    hop_key_t drop [$];
    int       node;
    node = y * mesh_x + x;
    if (pend.first(k)) begin
      do begin if (int'(k[MAX_FLIT_W+:NODE_W]) == node) drop.push_back(k);
          end while (pend.next(k));
    end
    foreach (drop[i]) pend.delete(drop[i]);
    mc.reset_router(x, y);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) sent.delete(crd_key(x, y, p, vc_t'(v)));
    end
  endfunction

  function void on_in_head(int x, int y, port_e p, vc_t vc, flit_data_t d, longint cycle);
    hop_t h;
    if (get_hdr(d).mcast) begin
      mc.on_in_head(x, y, p, vc, d, cycle);
      return;
    end
    h.in_port  = p;
    h.in_vc    = vc;
    h.in_route = get_hdr(d).route;
    h.cycle    = cycle;
    pend[key(x, y, d)].push_back(h);
  endfunction

  // Route field r names a port built at router (x,y) (values 5-7 never; N, E, S, W not at the
  // mesh edge). A head that enters with an unbuilt route field has it replaced by the route
  // computation's route (header protection, route filter): the rules below then take the route
  // at (x,y) in place of the route field it entered with.
  function bit route_built(int x, int y, port_e r);
    case (r)
      PORT_L:  return 1'b1;
      PORT_N:  return y + 1 < int'(mesh_y);
      PORT_E:  return x + 1 < int'(mesh_x);
      PORT_S:  return y > 0;
      PORT_W:  return x > 0;
      default: return 1'b0;
    endcase
  endfunction

  // Node bypass in force (a failed router in the model's map).
  function bit bypass_on();
    return rm != null && rm.any_failed();
  endfunction

  function void on_out_head(int x, int y, port_e q, vc_t vc, flit_data_t d, longint cycle);
    route_hdr_t h;
    hop_key_t   k;
    hop_t       in;
    h = get_hdr(d);
    if (h.mcast) begin
      mc.on_out_head(x, y, q, vc, d, cycle);
      return;
    end
    heads++;
    k = key(x, y, d);
    if (!pend.exists(k) || pend[k].size() == 0) begin
      tb_error($sformatf(
               "router (%0d,%0d): head to (%0d,%0d) left port %s but never entered",
               x,
               y,
               h.dst_x,
               h.dst_y,
               q.name()
               ));
      return;
    end
    in = pend[k].pop_front();
    if (pend[k].size() == 0) pend.delete(k);
    if (rm != null && (bypass_on() || rm.next_valid)) begin
      string why = byp_hop_err(x, y, in, q, vc, h);
      // A map written but not yet applied: taken on the first head that only it explains.
      if (why != "" && rm.next_valid) begin
        bit [63:0] old = rm.get_map();
        rm.set_map(rm.next_map);
        if (byp_hop_err(x, y, in, q, vc, h) == "") rm.next_valid = 1'b0;
        else rm.set_map(old);
      end
      if (bypass_on()) begin
        if (why != "") why = byp_hop_err(x, y, in, q, vc, h);
        if (why != "") tb_error($sformatf("router (%0d,%0d): %s", x, y, why));
        byp_heads++;
        hop_tail(x, y, in, q, vc, d, cycle);
        return;
      end
    end
    xy_hop(x, y, in, q, vc, d, cycle);
  endfunction

  // The node-bypass rules for one head at router (x,y): "" when it keeps them.
  function string byp_hop_err(int x, int y, hop_t in, port_e q, vc_t vc, route_hdr_t h);
    int unsigned cur = y * mesh_x + x;
    int unsigned dst = h.dst_y * mesh_x + h.dst_x;
    port_e       exp_q = rm.route(cur, dst);
    vc_t         exp_vc = rm.out_vc(cur, in.in_port, in.in_vc, q);
    bit          deliver = (cur == rm.serving(dst) && q == rm.ni_port(dst));
    int          nxt = rm.next_node(cur, q);
    port_e       nxt_r;
    // The empty map (a map being announced back to empty): the first-release routes.
    if (!rm.any_failed()) begin
      port_e                 xy = rm.xy_port(cur, dst);
      logic  [NUM_PORTS-1:0] prod = productive_ports(coord_t'(x), coord_t'(y), h.dst_x, h.dst_y);
      if (in.in_vc == VC_RSP_ADAPTIVE) return prod[q] ? "" : "adaptive head not minimal";
      return (q == xy && (in.in_route == xy || !route_built(
          x, y, in.in_route
      ))) ? "" : "head not on its XY route";
    end
    if (rm.failed[cur]) return $sformatf("head to node %0d passed the failed router", dst);
    if (q != exp_q)
      return $sformatf(
          "head to node %0d left on %s, R(C, D, M) is %s", dst, q.name(), exp_q.name()
      );
    if (in.in_route != exp_q && route_built(x, y, in.in_route))
      return $sformatf(
          "head to node %0d came in with route field %s, R(C, D, M) is %s",
          dst,
          in.in_route.name(),
          exp_q.name()
      );
    if (rm.enters_failed(cur, q) && !deliver)
      return $sformatf("head to node %0d sent on %s into the failed router", dst, q.name());
    nxt_r = deliver ? PORT_L : rm.route(nxt, dst);
    if (!deliver && h.route != nxt_r)
      return $sformatf(
          "head to node %0d left %s with route field %s, R at the next router is %s",
          dst,
          q.name(),
          h.route.name(),
          nxt_r.name()
      );
    if (vc != exp_vc)
      return $sformatf(
          "head to node %0d in on %s VC %0d left %s on VC %0d, the layer rule gives %0d",
          dst,
          in.in_port.name(),
          in.in_vc,
          q.name(),
          vc,
          exp_vc
      );
    return "";
  endfunction

  // First-release rules: XY, minimal adaptive on VC 3, the VC classes.
  function void xy_hop(int x, int y, hop_t in, port_e q, vc_t vc, flit_data_t d, longint cycle);
    route_hdr_t                 h;
    port_e                      exp_route;
    port_e                      xy;
    logic       [NUM_PORTS-1:0] prod;
    h = get_hdr(d);
    exp_route = (q == PORT_L) ? PORT_L :
        xy_route_next(coord_t'(x), coord_t'(y), q, h.dst_x, h.dst_y);
    if (h.route != exp_route) begin
      tb_error($sformatf(
               "router (%0d,%0d): head to (%0d,%0d) left port %s with route %s, %s%s",
               x,
               y,
               h.dst_x,
               h.dst_y,
               q.name(),
               h.route.name(),
               "expected ",
               exp_route.name()
               ));
    end
    xy = xy_route(coord_t'(x), coord_t'(y), h.dst_x, h.dst_y);
    if (in.in_route != xy && route_built(x, y, in.in_route)) begin
      tb_error($sformatf(
               "router (%0d,%0d): head to (%0d,%0d) came in with route field %s, XY route is %s",
               x,
               y,
               h.dst_x,
               h.dst_y,
               in.in_route.name(),
               xy.name()
               ));
    end
    if (in.in_vc == VC_RSP_ADAPTIVE) begin
      adaptive_heads++;
      prod = productive_ports(coord_t'(x), coord_t'(y), h.dst_x, h.dst_y);
      if (!prod[q]) begin
        tb_error($sformatf(
                 "router (%0d,%0d): adaptive head to (%0d,%0d) left on port %s, not minimal",
                 x,
                 y,
                 h.dst_x,
                 h.dst_y,
                 q.name()
                 ));
      end
      if (q != xy) begin
        non_xy_heads++;
        if (vc != VC_RSP_ADAPTIVE) begin
          tb_error($sformatf(
                   "router (%0d,%0d): adaptive head left on the non-XY port %s on VC %0d",
                   x,
                   y,
                   q.name(),
                   vc
                   ));
        end
      end
      if (vc == VC_RSP_ESCAPE) escape_heads++;
    end else if (q != xy) begin
      tb_error($sformatf(
               "router (%0d,%0d): head on VC %0d to (%0d,%0d) left on port %s, XY route is %s",
               x,
               y,
               in.in_vc,
               h.dst_x,
               h.dst_y,
               q.name(),
               xy.name()
               ));
    end
    hop_tail(x, y, in, q, vc, d, cycle);
  endfunction

  // Checks and records of every head: paths, escape VC, turn back, VC network, latency.
  function void hop_tail(int x, int y, hop_t in, port_e q, vc_t vc, flit_data_t d, longint cycle);
    route_hdr_t  h;
    int unsigned id;
    int          pk;
    longint      lat;
    bit          byp;
    bit          deliver;
    h = get_hdr(d);
    byp = bypass_on();
    // The head leaves toward its NI: the local port, or the bypass port of a bypassed NI.
    deliver = (q == PORT_L) || (byp && q == rm.ni_port(h.dst_y * mesh_x + h.dst_x) &&
                                y * mesh_x + x == rm.serving(h.dst_y * mesh_x + h.dst_x));
    if (byp && deliver && q != PORT_L) byp_deliveries++;
    if (deliver) mc.on_unicast_delivery(h.dst_y * mesh_x + h.dst_x, h.pkt_type);
    if (byp && vc != in.in_vc) layer_turns++;
    // With testbench packet ids (record_paths): the packet's whole path, not only this hop.
    id = get_pkt_id(d);
    if (record_paths && in.in_vc == VC_RSP_ESCAPE) escaped[id] = 1'b1;
    if (record_paths && !byp && escaped.exists(id) && vc != VC_RSP_ESCAPE) begin
      tb_error($sformatf(
               "router (%0d,%0d): packet %0d, on the escape VC at an earlier hop, left on VC %0d",
               x,
               y,
               id,
               vc
               ));
    end
    if (deliver) escaped.delete(id);
    if (record_paths) begin
      if (!path.exists(id)) path[id] = "";
      path[id] = {path[id], $sformatf("(%0d,%0d)%s ", x, y, q.name())};
      if (deliver) begin
        pk = pair_key(h.src_x, h.src_y, h.dst_x, h.dst_y);
        if (!pair_paths.exists(pk) || !pair_paths[pk].exists(path[id])) begin
          pair_paths[pk][path[id]] = 0;
        end
        pair_paths[pk][path[id]]++;
        path.delete(id);
      end
    end
    // A head turns back only on the local port, or under node bypass on the bypass port: the
    // bypassed NI's head for its own tile comes in and leaves there (source and destination
    // both replaced by this bypass neighbour).
    if (in.in_port == q && q != PORT_L && !(byp && deliver && rm.is_bypass_port(
            y * mesh_x + x, q
        ))) begin
      tb_error($sformatf("router (%0d,%0d): head turned back on port %s", x, y, q.name()));
    end
    // Under node bypass the layer rule (checked above) moves heads from VC 0 and 2 to 1 and 3.
    if (in.in_vc / VCS_PER_VNET != vc / VCS_PER_VNET
        || (!byp && in.in_vc < VC_RSP_ESCAPE && in.in_vc != vc)
        || (!byp && in.in_vc == VC_RSP_ESCAPE && vc != VC_RSP_ESCAPE)) begin
      tb_error(
          $sformatf(
          "router (%0d,%0d): head in on VC %0d left port %s on VC %0d", x, y, in.in_vc, q.name(), vc
          ));
    end
    lat = cycle - in.cycle;
    if (hop_lat_min < 0 || lat < hop_lat_min) hop_lat_min = lat;
    if (lat > hop_lat_max) hop_lat_max = lat;
  endfunction

  // Kinds of link traffic at or toward a failed router that the bypass rules judge.
  typedef enum int {
    LINK_IN_FLIT,
    LINK_IN_CREDIT,
    LINK_OUT_FLIT
  } link_event_e;

  // The node-bypass rule for one flit or credit of router (x,y) port p under the map in force:
  // "" when it keeps it. A flit on an input never at a failed router (its links are held idle)
  // and never from one (its outputs are zero) except from the bypassed NI on the bypass port; a
  // credit an input returns never toward a failed router (no flit came from it) except to the
  // bypassed NI on the bypass port; a flit an output sends never into a failed router except on
  // the bypass port (to the NI).
  function string link_err(link_event_e ev, int x, int y, port_e p);
    int unsigned cur = y * mesh_x + x;
    if (!bypass_on()) return "";
    case (ev)
      LINK_IN_FLIT: begin
        if (rm.failed[cur]) return $sformatf("flit on input %s of the failed router", p.name());
        if (rm.enters_failed(cur, p) && !rm.is_bypass_port(cur, p))
          return $sformatf("flit on input %s from the failed router", p.name());
      end
      LINK_IN_CREDIT: begin
        if (p == PORT_L) return "";
        if (rm.failed[cur] || (rm.enters_failed(cur, p) && !rm.is_bypass_port(cur, p)))
          return $sformatf("credit returned on %s toward the failed router", p.name());
      end
      default: begin
        if (p != PORT_L && rm.enters_failed(cur, p) && !rm.is_bypass_port(cur, p))
          return $sformatf("flit sent on %s into the failed router", p.name());
      end
    endcase
    return "";
  endfunction

  // Judges one flit or credit. A map written but not yet applied (announced with expect_map())
  // is taken on the first flit or credit that only it explains, as for heads: the map changes
  // only while the fabric is drained, so traffic that the old map forbids and the pending map
  // allows (an NI's first flits into its own router once its failure is removed) shows that the
  // fabric applied the pending map.
  function void link_event(link_event_e ev, int x, int y, port_e p);
    string why;
    if (rm == null) return;
    why = link_err(ev, x, y, p);
    if (why != "" && rm.next_valid) begin
      bit [63:0] old = rm.get_map();
      rm.set_map(rm.next_map);
      why = link_err(ev, x, y, p);
      if (why == "") rm.next_valid = 1'b0;
      else rm.set_map(old);
    end
    if (why != "") tb_error($sformatf("router (%0d,%0d): %s", x, y, why));
  endfunction

  // A flit on input port p of router (x,y).
  function void on_in_flit(int x, int y, port_e p);
    link_event(LINK_IN_FLIT, x, y, p);
  endfunction

  // A credit that router (x,y) returns on input port p.
  function void on_in_credit(int x, int y, port_e p);
    link_event(LINK_IN_CREDIT, x, y, p);
  endfunction

  // Credit tracking on inter-router output ports (the local port's receiver is the NI).
  function void on_out_flit(int x, int y, port_e q, vc_t vc, longint cycle);
    if (q == PORT_L) return;
    link_event(LINK_OUT_FLIT, x, y, q);
    sent[crd_key(x, y, q, vc)].push_back(cycle);
    if (!link_flits.exists(crd_key(x, y, q, vc))) link_flits[crd_key(x, y, q, vc)] = 0;
    link_flits[crd_key(x, y, q, vc)]++;
  endfunction

  // Flits on the link of router (x,y) port q, VC vc, whose credit has not returned: the
  // occupancy of the downstream VC buffer (with flits and credits on their way).
  function int unsigned occupancy(int x, int y, port_e q, vc_t vc);
    int k;
    k = crd_key(x, y, q, vc);
    return sent.exists(k) ? sent[k].size() : 0;
  endfunction

  // Flits sent so far on the link of router (x,y) port q, VC vc.
  function longint unsigned flits_on(int x, int y, port_e q, vc_t vc);
    int k;
    k = crd_key(x, y, q, vc);
    return link_flits.exists(k) ? link_flits[k] : 0;
  endfunction

  function void on_out_credit(int x, int y, port_e q, vc_t vc, longint cycle);
    int     k;
    longint t;
    if (q == PORT_L) return;
    k = crd_key(x, y, q, vc);
    if (!sent.exists(k) || sent[k].size() == 0) return;  // the link checker reports this
    t = cycle - sent[k].pop_front();
    if (crd_int_min < 0 || t < crd_int_min) crd_int_min = t;
    if (t > crd_int_max) crd_int_max = t;
  endfunction

  static function int pair_key(int sx, int sy, int dx, int dy);
    return ((sy * 8 + sx) * 8 + dy) * 8 + dx;
  endfunction

  // Distinct paths recorded from (sx,sy) to (dx,dy).
  function int unsigned n_paths(int sx, int sy, int dx, int dy);
    int k;
    k = pair_key(sx, sy, dx, dy);
    return pair_paths.exists(k) ? pair_paths[k].size() : 0;
  endfunction

  function int unsigned in_flight();
    int unsigned n;
    n = 0;
    foreach (pend[k]) n += pend[k].size();
    return n;
  endfunction

  function void final_check();
    mc.final_check();
    if (in_flight() != 0) begin
      tb_error($sformatf("hop checker: %0d head flits entered a router and never left", in_flight()
               ));
    end
  endfunction
endclass
