// adaptive_hotspot: response traffic with a hotspot in one region. Node (1,0) is the hotspot:
// every other node sends adaptive and escape responses to it while its receiver stalls, so the
// links toward it back up; node (0,0) also sends a steady stream of adaptive responses to node
// (1,1), whose two minimal paths run through (1,0) (congested) and (0,1); the remaining nodes
// send uniform random responses and requests in the background. Checks (scoreboard, per-hop
// checker, selection checkers of every router): every packet delivered once and intact, every
// hop minimal, requests and escape responses on XY, no packet on the escape VC ever back on
// the adaptive VC, every cong_value against its model; and the flits of the pair (0,0) to
// (1,1) must have taken both of its minimal paths.
class bsn_mesh_test_adaptive_hotspot extends bsn_mesh_test;
  int unsigned pkts_per_node = 60;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_hop_chk hc;
    bsn_link_pkt_cfg cfg;
    int unsigned     hot;
    int unsigned     src;
    int unsigned     dst;
    int unsigned     multi;
    int unsigned     pairs;
    int              pk;
    void'($value$plusargs("pkts=%d", pkts_per_node));
    hc              = bsn_link_hop_chk::get();
    hc.record_paths = 1'b1;
    hot             = env.node(1, 0);
    src             = env.node(0, 0);
    dst             = env.node(1, 1);
    cfg             = env.new_cfg();
    cfg.len_min     = 1;
    cfg.len_max     = 8;
    $display("adaptive_hotspot: hotspot node %0d, watched pair %0d -> %0d", hot, src, dst);
    env.rcv[hot].set_delay(0, 4);
    env.rcv[hot].set_stall(25, 40);
    for (int unsigned k = 0; k < pkts_per_node; k++) begin
      for (int unsigned s = 0; s < env.num_nodes(); s++) begin
        if (s == hot) continue;
        env.drv[s].push(env.make_pkt(
                        s,
                        hot,
                        (k % 4 == 3) ? VC_RSP_ESCAPE : VC_RSP_ADAPTIVE,
                        $urandom_range(
                            8, 2
                        ),
                        $urandom_range(
                            3)
                        ));
        if (s == src) begin
          env.drv[s].push(env.make_pkt(s, dst, VC_RSP_ADAPTIVE, $urandom_range(3, 1), 0));
        end else if (k % 3 == 0) begin
          env.drv[s].push(env.rand_pkt(s, cfg));
        end
      end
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
    pk = bsn_link_hop_chk::pair_key(0, 0, 1, 1);
    if (hc.pair_paths.exists(pk)) begin
      foreach (hc.pair_paths[pk][p]) $display("  path %s: %0d packets", p, hc.pair_paths[pk][p]);
    end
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
    if (hc.non_xy_heads == 0) tb_error("adaptive_hotspot: no adaptive head left on a non-XY port");
  endtask
endclass
