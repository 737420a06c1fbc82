// bsn_mesh_env: the link agents around bsn_mesh. Every node's local input link has a driver (the
// NI's transmitter), every local output link a receiver and a monitor (the NI's receiver); link
// index = node id. Packets are built as an NI builds them: route field = XY route at the source
// router; expected sink = destination node, expected route field there = PORT_L. Node bypass
// (apply_map(), only while the mesh is drained): the bench drives the fault map and the routing
// model's fault configuration into the mesh and gives the model to the hop checker; packets are
// then built as the NI documents state under a map: requests on VC 0, responses on VC 2, route
// field R(C, D, M) at the first router (the bypass neighbour's for a bypassed NI), and the VC
// expected at the sink from the model's path (the layer rule); the sink stays the destination
// node's local output link (a bypassed NI's link is joined to its bypass neighbour's port).
class bsn_mesh_env extends bsn_link_env;
  int unsigned mesh_x;
  int unsigned mesh_y;
  int unsigned cong_base = CONG_BASE_RESET;  // driven to every router
  bsn_mesh_pm pm;  // NI side of the sleep handshake, clock-gating accounting (idle_time)
  // Node bypass: the routing model, and the fault map and configuration driven to the mesh
  bsn_route_model_pkg::bsn_route_model rm;
  bit [63:0] fault_map = '0;
  byp_cfg_t fault_cfg = '0;
  longint unsigned byp_watch;  // router cycles watched under an applied map (bench top)

  function new(int unsigned mesh_x, int unsigned mesh_y, int unsigned flit_w,
               int unsigned vc_depth);
    super.new(mesh_x * mesh_y, mesh_x * mesh_y, vc_depth, flit_w);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    pm          = new(mesh_x * mesh_y);
    rm          = bsn_route_model_pkg::bsn_route_model::ring(mesh_x, mesh_y);
    if (!$value$plusargs("pm_idle=%d", pm.idle_time)) pm.idle_time = 0;
  endfunction

  // The NI transmitter model of node i drives the driver of its local input link.
  function void add_pm(int i);
    pm.drv[i] = drv[i];
  endfunction

  function int unsigned num_nodes();
    return mesh_x * mesh_y;
  endfunction

  function int unsigned node(int unsigned x, int unsigned y);
    return y * mesh_x + x;
  endfunction

  function int unsigned hops(int unsigned s, int unsigned d);
    int sx;
    int sy;
    int dx;
    int dy;
    sx = s % mesh_x;
    sy = s / mesh_x;
    dx = d % mesh_x;
    dy = d / mesh_x;
    return ((sx > dx) ? sx - dx : dx - sx) + ((sy > dy) ? sy - dy : dy - sy);
  endfunction

  // Applies fault map m (the caller has drained the mesh): the model and the hop checker take it
  // in the same cycle as the mesh.
  function void apply_map(bit [63:0] m);
    rm.set_map(m);
    rm.next_valid = 1'b0;
    bsn_link_hop_chk::set_model(rm);
    fault_map = m;
    fault_cfg = rm.fault_cfg();
  endfunction

  // Under an applied map: the injection VC, first route field and expected sink VC of p.
  function void byp_fix(bsn_link_pkt p, int unsigned s, int unsigned d);
    bsn_route_model_pkg::route_hop_t hops[$];
    string                           why;
    if (!rm.any_failed()) return;
    p.vc = rm.inject_vc(p.vc);
    rm.path(s, d, p.vc, hops, why);
    if (why != "" || hops.size() == 0) begin
      tb_error($sformatf("mesh env: no model path from %0d to %0d: %s", s, d, why));
      return;
    end
    p.set_first_route(hops[0].out_port);
    p.exp_vc = int'(hops[hops.size()-1].out_vc);
  endfunction

  function bsn_link_pkt make_pkt(int unsigned s, int unsigned d, vc_t vc, int unsigned len,
                                 int unsigned qos);
    bsn_link_pkt p;
    p = new();
    p.set_fields(coord_t'(s % mesh_x), coord_t'(s / mesh_x), coord_t'(d % mesh_x),
                 coord_t'(d / mesh_x), vc, (QOS_LEVEL_W)'(qos), len, flit_w);
    p.exp_sink  = int'(d);
    p.exp_route = PORT_L;
    byp_fix(p, s, d);
    return p;
  endfunction

  // Random packet from node s within cfg; the source itself is never a destination.
  function bsn_link_pkt rand_pkt(int unsigned s, bsn_link_pkt_cfg cfg);
    bsn_link_pkt_cfg c;
    bsn_link_pkt     p;
    c             = cfg.copy();
    c.dst_mask[s] = 1'b0;
    p             = new();
    p.randomize_pkt(c, coord_t'(s % mesh_x), coord_t'(s / mesh_x));
    p.exp_sink  = int'(p.dst_y) * mesh_x + int'(p.dst_x);
    p.exp_route = PORT_L;
    byp_fix(p, s, p.exp_sink);
    return p;
  endfunction

  function bsn_link_pkt_cfg new_cfg();
    bsn_link_pkt_cfg c;
    c = new(mesh_x, mesh_y, flit_w);
    return c;
  endfunction

  // Every NI driver holds all its credits after a drain.
  function void check_idle_credits();
    foreach (drv[i]) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (drv[i].credits[v] != vc_depth) begin
          tb_error($sformatf(
                   "node %0d VC %0d: %0d of %0d credits returned after drain",
                   i,
                   v,
                   drv[i].credits[v],
                   vc_depth
                   ));
        end
      end
    end
  endfunction

  function void set_send_pct(int unsigned lo, int unsigned hi);
    foreach (drv[i]) drv[i].send_pct = $urandom_range(hi, lo);
  endfunction
endclass
