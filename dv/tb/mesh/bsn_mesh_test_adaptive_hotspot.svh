// adaptive_hotspot: response traffic with a hotspot in one region. Node (1,0) is the hotspot:
// every other node sends adaptive and escape responses to it while its receiver stalls, so the
// links toward it back up; node (0,0) sends its share on the escape VC only, so that the flits
// held at the hotspot raise the congestion value of its port E (the XY port of the watched
// pair) while its adaptive input VC stays empty; the remaining nodes also send uniform random
// responses and requests in the background. Once the congestion model of router (0,0) shows
// port E above port N, node (0,0) sends a stream of adaptive responses to node (1,1), whose two
// minimal paths run through (1,0) (congested) and (0,1), one packet at a time, each after the
// one before has left the source, so that every watched head selects from an empty input VC.
// Checks (scoreboard, per-hop checker, selection checkers of every router): every packet
// delivered once and intact, every hop minimal, requests and escape responses on XY, no packet
// on the escape VC ever back on the adaptive VC, every cong_value against its model; port E of
// (0,0) must become more congested than port N; the flits of the pair (0,0) to (1,1) must have
// taken both of its minimal paths, with at least one packet through (0,1) (counted).
class bsn_mesh_test_adaptive_hotspot extends bsn_mesh_test;
  localparam int unsigned LOAD_MAX = 20000;  // cycles to wait for the congestion on port E
  localparam int unsigned GAP = 8;  // idle cycles after a watched packet has left its source
  int unsigned pkts_per_node = 60;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_hop_chk hc;
    bsn_link_sel_chk sc;
    bsn_link_pkt_cfg cfg;
    int unsigned     hot;
    int unsigned     src;
    int unsigned     dst;
    int unsigned     multi;
    int unsigned     pairs;
    int unsigned     via_xy;
    int unsigned     via_other;
    int unsigned     sent_cong;
    longint          t0;
    int              pk;
    string           xy_hop;
    port_e           xy_port;
    void'($value$plusargs("pkts=%d", pkts_per_node));
    hc              = bsn_link_hop_chk::get();
    hc.record_paths = 1'b1;
    sc              = bsn_link_sel_chk::get(0, 0);
    hot             = env.node(1, 0);
    src             = env.node(0, 0);
    dst             = env.node(1, 1);
    cfg             = env.new_cfg();
    cfg.len_min     = 1;
    cfg.len_max     = 8;
    $display("adaptive_hotspot: hotspot node %0d, watched pair %0d -> %0d", hot, src, dst);
    if (sc == null) tb_error("adaptive_hotspot: no selection checker at router (0,0)");
    env.rcv[hot].set_delay(0, 4);
    env.rcv[hot].set_stall(25, 40);
    // Load: the hotspot traffic of every node, queued at once; node (0,0) on the escape VC.
    for (int unsigned k = 0; k < pkts_per_node; k++) begin
      for (int unsigned s = 0; s < env.num_nodes(); s++) begin
        vc_t v;
        if (s == hot) continue;
        v = (k % 4 == 3 || s == src) ? VC_RSP_ESCAPE : VC_RSP_ADAPTIVE;
        env.drv[s].push(env.make_pkt(s, hot, v, $urandom_range(8, 2), $urandom_range(3)));
        if (s != src && k % 3 == 0) env.drv[s].push(env.rand_pkt(s, cfg));
      end
    end
    // Wait until the model's congestion value of port E of (0,0) is above that of port N.
    t0 = env.cycle;
    while (sc != null && sc.exp_cong[PORT_E] <= sc.exp_cong[PORT_N]
           && env.cycle - t0 < LOAD_MAX) begin
      env.wait_cycles(1);
    end
    if (sc != null) begin
      $display("adaptive_hotspot: cycle %0d, router (0,0) congestion E %0d, N %0d: %s", env.cycle,
               sc.exp_cong[PORT_E], sc.exp_cong[PORT_N], "watched traffic starts");
      if (sc.exp_cong[PORT_E] <= sc.exp_cong[PORT_N]) begin
        tb_error(
            $sformatf(
            "adaptive_hotspot: port E of (0,0) not more congested than N after %0d cycles", LOAD_MAX
            ));
      end
    end
    // Watched traffic: one packet at a time from an empty adaptive VC at the source.
    sent_cong = 0;
    for (int unsigned k = 0; k < pkts_per_node; k++) begin
      if (sc != null && sc.exp_cong[PORT_E] > sc.exp_cong[PORT_N]) sent_cong++;
      env.drv[src].push(env.make_pkt(src, dst, VC_RSP_ADAPTIVE, $urandom_range(3, 1), 0));
      while (env.drv[src].queued(VC_RSP_ADAPTIVE) != 0) env.wait_cycles(1);
      env.wait_cycles(GAP);
    end
    env.drain(100000);
    env.check_idle_credits();
    multi = 0;
    pairs = 0;
    foreach (hc.pair_paths[k]) begin
      pairs++;
      if (hc.pair_paths[k].size() >= 2) multi++;
    end
    $display("adaptive_hotspot: %0d of %0d source-destination pairs took more than one path",
             multi, pairs);
    $display("adaptive_hotspot: %0d adaptive heads, %0d on a non-XY port, %0d on the escape VC",
             hc.adaptive_heads, hc.non_xy_heads, hc.escape_heads);
    $display("adaptive_hotspot: pair %0d -> %0d took %0d paths", src, dst, hc.n_paths(0, 0, 1, 1));
    pk        = bsn_link_hop_chk::pair_key(0, 0, 1, 1);
    xy_port   = PORT_E;
    xy_hop    = $sformatf("(0,0)%s ", xy_port.name());
    via_xy    = 0;
    via_other = 0;
    if (hc.pair_paths.exists(pk)) begin
      foreach (hc.pair_paths[pk][p]) begin
        $display("  path %s: %0d packets", p, hc.pair_paths[pk][p]);
        if (p.substr(0, xy_hop.len() - 1) == xy_hop) via_xy += hc.pair_paths[pk][p];
        else via_other += hc.pair_paths[pk][p];
      end
    end
    $display("MEASURE make test, mesh test adaptive_hotspot: pair (0,0) to (1,1) %0d %s %0d %s",
             via_xy, "packets via (1,0) (XY),", via_other, "via (0,1)");
    $display("adaptive_hotspot: %0d of %0d watched packets sent while E was above N", sent_cong,
             pkts_per_node);
    if (hc.n_paths(0, 0, 1, 1) < 2) begin
      tb_error($sformatf(
               "adaptive_hotspot: pair %0d -> %0d used %0d minimal path(s), not both",
               src,
               dst,
               hc.n_paths(
                   0, 0, 1, 1
               )
               ));
    end
    if (via_other == 0) tb_error("adaptive_hotspot: no packet of the pair took the path via (0,1)");
    if (hc.non_xy_heads == 0) tb_error("adaptive_hotspot: no adaptive head left on a non-XY port");
  endtask
endclass
