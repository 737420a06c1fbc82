// pm_random: random traffic with router clock gating at the idle time T (default 1, the
// shortest). Phase 1, low load: every node injects a five-flit packet with probability
// load_pct / 100 per cycle (+load_pct, default 1: 0.05 flits per node and cycle) to a uniformly
// random other node, on a random VC, for window cycles (+window, default 6000); prints the share
// of router cycles gated in that window. Phase 2: the random traffic of uniform_random (lengths 1
// to 9, every VC and QoS level, random gaps, three backpressure phases at the receivers). The
// scoreboard checks every packet; the bench's accounting checks every router in every cycle (no
// flit or credit in a gated cycle or on an acknowledged link), every driver holds all its credits
// after the drain, and every router's gated-cycle counter equals the gated edges and SLEEP
// cycles the bench saw.
class bsn_mesh_test_pm_random extends bsn_mesh_test;
  int unsigned load_pct      = 1;
  int unsigned window        = 6000;
  int unsigned pkts_per_node = 90;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    longint unsigned g0;
    longint unsigned e0;
    longint unsigned f0;
    longint unsigned f1;
    real             share_low;
    real             share_all;
    real             load;
    void'($value$plusargs("load_pct=%d", load_pct));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("pkts=%d", pkts_per_node));
    pm_default_idle(1);
    cfg         = env.new_cfg();
    cfg.len_min = 5;
    cfg.len_max = 5;
    env.set_rcv_delay(0, 0);
    foreach (env.drv[s]) env.drv[s].send_pct = 100;
    env.wait_cycles(50);
    g0 = env.pm.gated_total();
    e0 = env.pm.clk_edges;
    f0 = 0;
    foreach (env.mon[d]) f0 += env.mon[d].flits;
    for (int unsigned c = 0; c < window; c++) begin
      for (int unsigned s = 0; s < env.num_nodes(); s++) begin
        if ($urandom_range(99) < load_pct) env.drv[s].push(env.rand_pkt(s, cfg));
      end
      env.wait_cycles(1);
    end
    share_low = real'(env.pm.gated_total() - g0) / real'((env.pm.clk_edges - e0) * env.num_nodes());
    f1 = 0;
    foreach (env.mon[d]) f1 += env.mon[d].flits;
    load = real'(f1 - f0) / real'(window) / real'(env.num_nodes());
    $display("MEASURE pm_gated_share_low_load=%0.3f of router cycles (T=%0d, %0.3f %s)", share_low,
             env.pm.idle_time, load, "flits/node/cycle delivered");
    env.drain(20000);
    // Phase 2: random traffic with backpressure.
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
    env.wait_cycles(20);
    env.check_idle_credits();
    pm_check_counts("pm_random", share_all);
    env.pm.report();
    $display("MEASURE pm_random wakeups=%0d gated_share_all=%0.3f (T=%0d)", env.pm.wakeups(),
             share_all, env.pm.idle_time);
    if (env.pm.wakeups() == 0) tb_error("pm_random: no router woke from a gated clock");
  endtask
endclass
