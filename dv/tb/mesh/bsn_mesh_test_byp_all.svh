// byp_all: node bypass at every single failed router position (router document, node bypass
// and fault-aware routing; +byp_node=<n> for one position). For each position, on the drained
// mesh the bench applies the map with that router failed (the routing model's fault
// configuration, the hop checker's model), then: (1) all-to-all random traffic, the bypassed
// NI included as source and destination, both networks, 1 to 9 flits, light backpressure;
// (2) saturation: every NI keeps a full source queue while every ejection holds all its
// credits for HOLD cycles, then releases them; (3) drain. Checked: the scoreboard (every packet
// once, intact, at its destination's NI, on the VC of the model's path, request order per
// stream), the hop checker (every head on R(C, D, M) with the layer rule, nothing toward the
// failed router but on the bypass port), the bench (no flit on any input of the failed router,
// every cycle, on the ungated clock), the bound node-bypass checker, every NI credit back after
// the drain, and that the bypassed NI sent and received packets. At the end the empty map is
// applied and a last round runs under the first-release rules.
class bsn_mesh_test_byp_all extends bsn_mesh_test;
  localparam int unsigned HOLD = 1200;  // below the deadlock watchdog's 4000 cycles
  // Cycles after a drain before a map change: the last credits between routers return (a map
  // is applied only while the fabric is drained, credits included).
  localparam int unsigned QUIET = 20;
  int unsigned pkts_per_node = 40;
  int unsigned nodes[$];

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  // Traffic of one position: random, saturation with held ejections, drain.
  task traffic(int unsigned f, bsn_link_pkt_cfg cfg, output longint unsigned from_f,
               output longint unsigned to_f);
    longint unsigned d0;
    longint unsigned n0;
    from_f = 0;
    to_f   = 0;
    d0     = env.mon[f].flits;
    n0     = env.drv[f].pkts_sent;
    set_backpressure(1);
    env.set_send_pct(30, 100);
    queue_random(pkts_per_node, cfg);
    while (env.queued() > env.num_nodes()) env.wait_cycles(10);
    set_backpressure(0);
    foreach (env.drv[s]) env.drv[s].send_pct = 100;
    queue_random(pkts_per_node / 2, cfg);
    env.wait_cycles(50);
    foreach (env.rcv[d]) env.rcv[d].hold = 1'b1;
    env.wait_cycles(HOLD);
    foreach (env.rcv[d]) env.rcv[d].hold = 1'b0;
    env.drain(40000);
    env.check_idle_credits();
    from_f = env.drv[f].pkts_sent - n0;
    to_f   = env.mon[f].flits - d0;
  endtask

  virtual task run();
    bsn_link_pkg::bsn_link_hop_chk hc;
    bsn_link_pkt_cfg               cfg;
    int unsigned                   n;
    void'($value$plusargs("pkts=%d", pkts_per_node));
    if ($value$plusargs("byp_node=%d", n)) nodes.push_back(n);
    else for (int unsigned k = 0; k < env.num_nodes(); k++) nodes.push_back(k);
    hc          = bsn_link_pkg::bsn_link_hop_chk::get();
    cfg         = env.new_cfg();
    cfg.len_min = 1;
    cfg.len_max = 9;
    foreach (nodes[k]) begin
      longint unsigned from_f;
      longint unsigned to_f;
      env.wait_cycles(QUIET);
      env.apply_map(64'(1) << nodes[k]);
      env.wait_cycles(4);
      traffic(nodes[k], cfg, from_f, to_f);
      $display("byp_all: router %0d failed: its NI sent %0d packets and received %0d flits",
               nodes[k], from_f, to_f);
      if (from_f == 0 || to_f == 0)
        tb_error($sformatf("byp_all: the bypassed NI of node %0d sent or received nothing", nodes[k]
                 ));
    end
    env.wait_cycles(QUIET);
    env.apply_map('0);
    env.wait_cycles(4);
    set_backpressure(1);
    queue_random(pkts_per_node / 2, cfg);
    set_backpressure(0);
    env.drain(40000);
    env.check_idle_credits();
    $display("MEASURE byp_all %0d positions; %0d heads checked under a failed router, %0d %s",
             nodes.size(), hc.byp_heads, hc.byp_deliveries,
             $sformatf("delivered on a bypass port, %0d layer changes; %0d router cycles watched",
                       hc.layer_turns, env.byp_watch));
    if (hc.byp_heads == 0 || hc.byp_deliveries == 0 || hc.layer_turns == 0)
      tb_error("byp_all: no head under a failed router, bypass delivery or layer change seen");
  endtask
endclass
