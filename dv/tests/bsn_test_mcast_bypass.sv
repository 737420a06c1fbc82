// mcast_bypass: multicast under a node-bypass fault map (multicast specification, initiator NI,
// unrolling). The failed router is an invalidation node's (edge-pair: router 1, server-mesh: the
// interior router 5; +byp_node=<n> chooses another). First a round with the map empty (tree
// multicast); then the map with that router failed is written through FAULT_MAP and applied
// through the fabric drain, and every initiator runs random reads and writes mixed with
// multicast writes to every group (group 0: every invalidation node, so the bypassed tile's
// invalidation port, now on its bypass neighbour's router, is among them). While the map is
// applied the initiator NIs must send one unicast write per destination (the NI flit monitors
// fail on a multicast packet, and count the copies), each following the detour routing (router
// checkers); the model checks the copies and the gathered B as for tree multicast. The map
// is removed at the end, with no traffic.
class bsn_test_mcast_bypass extends bsn_test_byp_base;
  bsn_mcast_ctl mc;
  int unsigned  node;

  function new(bsn_top_env env);
    super.new("mcast_bypass", env, 30);
    mc = new("mcast_bypass", env);
  endfunction

  virtual function void configure();
    if (!$value$plusargs("byp_node=%d", node)) node = (cfg.num_nodes == 4) ? 1 : 5;
    mc.setup();
  endfunction

  // Every initiator: n transactions, half of them multicast writes.
  task mixed_round(int unsigned n);
    bsn_top_traffic_seq seqs[$];
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_mcast_seq s = mc.traffic(i, n);
      s.mcast_pct = 50;
      s.max_out   = 8;
      seqs.push_back(s);
    end
    run_seqs(seqs);
    env.wait_idle();
  endtask

  function int unsigned unrolled_sent();
    int unsigned n = 0;
    foreach (env.flit_mons[k])
    if (!env.flit_mons[k].vif.is_tgt && env.flit_mons[k].vif.is_out)
      n += env.flit_mons[k].n_unrolled;
    return n;
  endfunction

  virtual task body();
    int unsigned u0;
    if (!mc.have_inv_ports()) return;
    for (int unsigned g = 0; g < cfg.mcast_groups; g++) mc.set_group(g, mc.rand_mask());
    mc.set_group(0, env.model.mcast.valid_mask());
    mixed_round(txns / 2);
    if (unrolled_sent() != 0)
      bsn_tb_log::error(name, $sformatf(
                        "%0d unicast copies sent with the fault map empty", unrolled_sent()));
    bsn_tb_log::info(name, $sformatf("router %0d fails", node));
    change_map(16'(1) << node);
    env.model.mcast.unroll = 1'b1;
    u0                     = env.model.mcast.n_done;
    mixed_round(txns);
    $display("MEASURE mcast_bypass %0d multicast writes under fault map %h, %0d unicast copies %s",
             env.model.mcast.n_done - u0, env.route.get_map(), unrolled_sent(), "sent");
    if (env.model.mcast.n_done == u0)
      bsn_tb_log::error(name, "no multicast write completed under the fault map");
    if (unrolled_sent() == 0) bsn_tb_log::error(name, "no unicast copy was sent under the map");
    env.model.mcast.unroll = 1'b0;
    restore();
  endtask

  virtual function void check();
    env.model.mcast.report();
    mc.copy_report(name);
    check_bypass_seen(1'b0);
  endfunction
endclass
