// uniform_random: every node sends random packets to uniformly random other nodes, on every VC
// (requests on VC 0/1 per packet, responses on VC 2/3), lengths 1..9 flits, all QoS levels,
// random injection gaps; the NI receivers apply no, light and heavy backpressure by phase. The
// scoreboard checks delivery, integrity, route field, VC rules and per-stream request order;
// the flit monitor bound into every router checks every hop.
class bsn_mesh_test_uniform_random extends bsn_mesh_test;
  int unsigned pkts_per_node = 240;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    void'($value$plusargs("pkts=%d", pkts_per_node));
    cfg         = env.new_cfg();
    cfg.len_min = 1;
    cfg.len_max = 9;
    for (int ph = 0; ph < 3; ph++) begin
      set_backpressure(ph);
      env.set_send_pct(30, 100);
      queue_random(pkts_per_node / 3, cfg);
      while (env.queued() > env.num_nodes()) env.wait_cycles(10);
    end
    set_backpressure(0);
    env.drain(40000);
    env.check_idle_credits();
  endtask
endclass
