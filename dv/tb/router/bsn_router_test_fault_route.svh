// fault_route / fault_filter: the router's fault-aware routing function against the routing
// model (router document, node bypass and fault-aware routing; error-protection document,
// header protection, for the route filter). For every supported map with one failed router
// other than the router under test (its four neighbours, where they exist, among them), the
// bench applies the model's fault configuration and the bypass-port flags (the router is the
// bypass neighbour B when the failed router's tile names it), and from the model's path of
// every ordered node pair on both networks (requests injected on VC 0, responses on VC 2) takes
// every hop at this router: its input port and VC, its route, output VC and next route field.
// One packet per such hop is sent on that input with that VC (length 1 to VC_DEPTH + 1 flits,
// random QoS), all hops of a map at once on random gaps; the scoreboard checks the output port
// (the model's R(C, D, M)), the route field there (R at the next router; PORT_L on the local
// port and on the bypass port toward the bypassed NI), the VC (the layer rule), integrity and
// per-stream order; the bound hop checker judges every head by the same model. Nothing may
// leave toward the failed router except on the bypass port. fault_filter sends the same hops
// with an unbuilt route field (5 to 7, or a port at the mesh edge; hpar regenerated, so no
// header error): the route filter must give the same output port and next route as R.
class bsn_router_test_fault_route extends bsn_router_test;
  bit                                  filter;
  bsn_route_model_pkg::bsn_route_model rm;
  int unsigned                         n_maps;
  int unsigned                         n_pkts;
  int unsigned                         n_turns;
  int unsigned                         n_byp;

  function new(bsn_router_env env, bit filter);
    super.new(env);
    this.filter = filter;
    rm          = bsn_route_model_pkg::bsn_route_model::ring(env.mesh_x, env.mesh_y);
  endfunction

  // An unbuilt route field at this router: one of the encodings above PORT_W, or a mesh port
  // that this router does not have.
  function port_e bad_route();
    port_e c[$];
    for (int p = 5; p < 8; p++) c.push_back(port_e'(p));
    for (int p = 1; p < NUM_PORTS; p++) if (!env.present[p]) c.push_back(port_e'(p));
    return c[$urandom_range(c.size()-1)];
  endfunction

  // The packet of hop k of a model path from src to dst at this router.
  function bsn_link_pkt hop_pkt(int unsigned src, int unsigned dst,
                                bsn_route_model_pkg::route_hop_t h);
    bsn_link_pkt p;
    bit          deliver;
    int unsigned cur;
    cur     = env.y * env.mesh_x + env.x;
    deliver = (cur == rm.serving(dst)) && (h.out_port == rm.ni_port(dst));
    p       = new();
    p.set_fields(coord_t'(src % env.mesh_x), coord_t'(src / env.mesh_x), coord_t'(dst % env.mesh_x),
                 coord_t'(dst / env.mesh_x), h.in_vc, (QOS_LEVEL_W)'($urandom_range(
                 NUM_QOS_LEVELS - 1)), $urandom_range(env.vc_depth + 1, 1), env.flit_w);
    p.set_first_route(filter ? bad_route() : h.out_port);
    p.exp_sink  = int'(h.out_port);
    p.exp_route = deliver ? PORT_L : rm.route(rm.next_node(cur, h.out_port), dst);
    p.exp_vc    = int'(h.out_vc);
    return p;
  endfunction

  // One map: every hop of every model path through this router, sent and drained.
  task run_map(int unsigned f);
    bsn_link_pkg::bsn_link_hop_chk hc;
    int unsigned                   cur;
    bit                            seen[string];
    cur = env.y * env.mesh_x + env.x;
    rm.set_map(64'(1) << f);
    hc            = bsn_link_pkg::bsn_link_hop_chk::get();
    hc.rm         = rm;
    env.fault_cfg = rm.fault_cfg();
    for (int q = 0; q < NUM_PORTS; q++) env.byp_in[q] = rm.is_bypass_port(cur, port_e'(q));
    env.wait_cycles(4);
    n_maps++;
    for (int unsigned s = 0; s < rm.num_nodes; s++) begin
      for (int unsigned d = 0; d < rm.num_nodes; d++) begin
        vc_t v0[2] = '{VC_REQ_NORMAL, VC_RSP_ESCAPE};
        if (s == d) continue;
        foreach (v0[k]) begin
          bsn_route_model_pkg::route_hop_t hops[$];
          string                           why;
          rm.path(s, d, v0[k], hops, why);
          if (why != "") begin
            tb_error($sformatf(
                     "fault_route: model path %0d -> %0d under failed router %0d: %s", s, d, f, why
                     ));
            continue;
          end
          foreach (hops[j]) begin
            string key;
            if (hops[j].node != cur) continue;
            // One packet per (input port, VC, destination, source): R depends on router,
            // destination and map only; the source keeps the stream order check meaningful.
            key = $sformatf("%0d.%0d.%0d.%0d", hops[j].in_port, hops[j].in_vc, d, s);
            if (seen.exists(key)) continue;
            seen[key] = 1'b1;
            if (!env.present[hops[j].in_port] || !env.present[hops[j].out_port]) begin
              tb_error($sformatf(
                       "fault_route: model hop at (%0d,%0d) on a port not built: %s",
                       env.x,
                       env.y,
                       bsn_route_model_pkg::bsn_route_model::path_str(
                           hops
                       )
                       ));
              continue;
            end
            if (hops[j].out_vc != hops[j].in_vc) n_turns++;
            if (hops[j].out_port != PORT_L && hops[j].out_port == rm.ni_port(d)) n_byp++;
            env.drv[hops[j].in_port].push(hop_pkt(s, d, hops[j]));
            n_pkts++;
          end
        end
      end
    end
    env.drain(20000);
    env.wait_cycles(8);
  endtask

  virtual task run();
    int unsigned cur;
    int unsigned n_next;
    cur    = env.y * env.mesh_x + env.x;
    n_next = 0;
    foreach (env.drv[i]) if (env.drv[i] != null) env.drv[i].send_pct = $urandom_range(100, 40);
    for (int unsigned f = 0; f < rm.num_nodes; f++) begin
      if (f == cur) continue;
      if (rm.adjacent(cur, f)) n_next++;
      run_map(f);
    end
    // Back to the empty map: the first-release routes again.
    rm.set_map('0);
    env.fault_cfg = '0;
    env.byp_in    = '0;
    env.wait_cycles(4);
    env.check_idle_credits();
    $display("MEASURE %s router (%0d,%0d): %0d maps (%0d with a neighbour failed), %0d %s",
             filter ? "fault_filter" : "fault_route", env.x, env.y, n_maps, n_next, n_pkts,
             $sformatf("packets, %0d layer changes, %0d deliveries on the bypass port", n_turns,
                       n_byp));
    if (n_next == 0 || n_pkts == 0) tb_error("fault_route: no map with a neighbour failed ran");
  endtask
endclass
