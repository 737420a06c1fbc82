// hotspot_flits: every other node sends to one node (a memory target node of the
// configuration), on all VCs, while that node's receiver stalls at random. Checks that the
// tree of congestion toward the hotspot drains, with every packet delivered intact and in order
// per request stream, and no deadlock.
class bsn_mesh_test_hotspot_flits extends bsn_mesh_test;
  int unsigned pkts_per_node = 40;
  int unsigned hot;

  function new(bsn_mesh_env env, int unsigned hot);
    super.new(env);
    this.hot = hot;
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    cfg               = env.new_cfg();
    cfg.dst_mask      = '0;
    cfg.dst_mask[hot] = 1'b1;
    cfg.len_min       = 1;
    cfg.len_max       = 6;
    $display("hotspot_flits: all nodes to node %0d", hot);
    env.rcv[hot].set_delay(0, 3);
    env.rcv[hot].set_stall(10, 20);
    for (int unsigned s = 0; s < env.num_nodes(); s++) begin
      if (s == hot) continue;
      for (int unsigned k = 0; k < pkts_per_node; k++) env.drv[s].push(env.rand_pkt(s, cfg));
    end
    env.drain(60000);
    env.check_idle_credits();
  endtask
endclass
