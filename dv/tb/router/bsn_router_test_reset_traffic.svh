// reset_traffic: reset asserted in the middle of random traffic on every port (flits in every
// pipeline stage, credits in flight, outputs stalled), then clean random traffic must pass with
// every check, all credits restored (credit probe on every output VC) and no stale flit or
// credit from before the reset.
class bsn_router_test_reset_traffic extends bsn_router_test;
  int unsigned rounds = 3;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  task traffic(int unsigned n, bit stall);
    bsn_link_pkt_cfg cfg;
    cfg         = env.new_cfg();
    cfg.len_max = 8;
    foreach (env.rcv[o]) begin
      if (env.rcv[o] == null) continue;
      env.rcv[o].set_delay(0, stall ? 6 : 0);
      env.rcv[o].set_stall(stall ? 10 : 0, 12);
    end
    foreach (env.drv[i]) begin
      if (env.drv[i] == null) continue;
      for (int unsigned k = 0; k < n; k++) env.drv[i].push(env.rand_pkt(port_e'(i), cfg));
    end
  endtask

  virtual task run();
    for (int r = 0; r < rounds; r++) begin
      traffic(60, 1'b1);
      env.wait_cycles($urandom_range(300, 50));
      $display("reset_traffic: reset in cycle %0d with %0d packets outstanding", env.cycle,
               env.sb.outstanding());
      env.reset($urandom_range(6, 1));
      traffic(40, r % 2 == 1);
      env.drain(20000);
      env.check_idle_credits();
    end
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        int unsigned d[$];
        env.dsts_to(port_e'(i), port_e'(o), d);
        if (d.size() == 0) continue;
        for (int v = 0; v < NUM_VCS; v++) env.credit_probe(port_e'(i), port_e'(o), vc_t'(v));
        break;
      end
    end
  endtask
endclass
