// deadlock_random: random response traffic, mostly adaptive and long, to random destinations,
// while the ejections of sets of nodes (at most half of them) stall for random periods and are
// released, so that cycles of adaptive VCs fill and must drain through the escape VCs. Stall
// rounds come in threes: the first stalls two opposite corners of a randomly chosen 2 x 2 square
// of the mesh (plus random further nodes), so that the packets of the other two corners to them,
// and theirs to each other along their XY paths, hold VC 3 of all four links of one cycle around
// that square; the other two stall random nodes, each with probability 1/3. Every 2 x 2 square
// of the mesh is probed for a full cycle of VC 3 links (counted, with the stall rounds in which
// one was full; at least one must occur). Checks: everything delivered and intact, the deadlock
// watchdog on throughout (no delivery for 4000 cycles with packets outstanding fails), per-hop
// and selection checks, all credits back after the final drain. +seed=N gives other random runs;
// +pkts=N per node.
class bsn_mesh_test_deadlock_random extends bsn_mesh_test;
  int unsigned pkts_per_node = 150;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_hop_chk    hc;
    bsn_mesh_ring_probe pr          [$];
    bsn_link_pkt_cfg    cfg;
    longint unsigned    full_any;
    int unsigned        rounds;
    int unsigned        sq_rounds;
    int unsigned        full_rounds;
    int unsigned        sq_full;
    void'($value$plusargs("pkts=%d", pkts_per_node));
    hc              = bsn_link_hop_chk::get();
    hc.record_paths = 1'b1;
    for (int unsigned x = 0; x + 1 < env.mesh_x; x++) begin
      for (int unsigned y = 0; y + 1 < env.mesh_y; y++) begin
        bsn_mesh_ring_probe p;
        p = new(x, y, env.vc_depth);
        pr.push_back(p);
      end
    end
    cfg                          = env.new_cfg();
    cfg.vc_mask                  = '0;
    cfg.vc_mask[VC_RSP_ADAPTIVE] = 1'b1;
    cfg.len_min                  = 2;
    cfg.len_max                  = 3 * env.vc_depth;
    for (int unsigned s = 0; s < env.num_nodes(); s++) begin
      for (int unsigned k = 0; k < pkts_per_node; k++) begin
        bsn_link_pkt p;
        p = env.rand_pkt(s, cfg);
        // One packet in eight on the escape VC.
        if (k % 8 == 7) p = env.make_pkt(s, p.exp_sink, VC_RSP_ESCAPE, p.nflits(), 0);
        env.drv[s].push(p);
      end
    end
    full_any    = 0;
    rounds      = 0;
    sq_rounds   = 0;
    full_rounds = 0;
    sq_full     = 0;
    while (env.queued() != 0 || env.sb.outstanding() != 0) begin
      int unsigned len;
      int unsigned n;
      bit          sq;
      bit          was_full;
      // A new stall pattern, at most half of the nodes. In a square round, first the two
      // corners of one diagonal of a random square.
      n = 0;
      foreach (env.rcv[d]) env.rcv[d].hold = 1'b0;
      sq = (rounds % 3 == 0);
      if (sq) begin
        int unsigned sx;
        int unsigned sy;
        int unsigned dg;
        sx                                    = $urandom_range(env.mesh_x - 2);
        sy                                    = $urandom_range(env.mesh_y - 2);
        dg                                    = $urandom_range(1);
        env.rcv[env.node(sx+dg, sy)].hold     = 1'b1;
        env.rcv[env.node(sx+1-dg, sy+1)].hold = 1'b1;
        n                                     = 2;
        sq_rounds++;
      end
      foreach (env.rcv[d]) begin
        if (!env.rcv[d].hold && $urandom_range(2) == 0 && n < env.num_nodes() / 2) begin
          env.rcv[d].hold = 1'b1;
          n++;
        end
      end
      len      = sq ? $urandom_range(1500, 500) : $urandom_range(1500, 100);
      was_full = 1'b0;
      for (int unsigned k = 0; k < len; k++) begin
        env.wait_cycles(1);
        #0.01;
        foreach (pr[i]) begin
          pr[i].sample(env.cycle);
          if (pr[i].any_full()) begin
            full_any++;
            was_full = 1'b1;
          end
        end
      end
      if (was_full) full_rounds++;
      if (was_full && sq) sq_full++;
      rounds++;
      if (rounds > 400) begin
        tb_error("deadlock_random: traffic not finished after 400 stall rounds");
        break;
      end
    end
    foreach (env.rcv[d]) env.rcv[d].hold = 1'b0;
    env.drain(20000);
    env.check_idle_credits();
    foreach (pr[i]) $display("deadlock_random: %s", pr[i].sprint());
    $display("deadlock_random: %0d stall rounds, %0d square-cycles with a full VC 3 cycle", rounds,
             full_any);
    $display("deadlock_random: a VC 3 cycle was full in %0d of %0d stall rounds, %0d of %0d %s",
             full_rounds, rounds, sq_full, sq_rounds, "square rounds");
    $display("MEASURE make test, mesh test deadlock_random: %0d square-cycles full, %0d of %0d %s",
             full_any, full_rounds, rounds, "stall rounds");
    foreach (pr[i]) begin
      if (pr[i].moved_full[0][VC_RSP_ADAPTIVE] + pr[i].moved_full[1][VC_RSP_ADAPTIVE] != 0) begin
        tb_error("deadlock_random: a VC 3 flit moved on a full cycle of VC 3 links");
      end
    end
    if (full_any == 0) tb_error("deadlock_random: no cycle of VC 3 links was ever full");
  endtask
endclass
