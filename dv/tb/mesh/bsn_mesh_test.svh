// bsn_mesh_test: base of the mesh tests; run() is the test body, started after reset.
virtual class bsn_mesh_test;
  bsn_mesh_env env;

  function new(bsn_mesh_env env);
    this.env = env;
  endfunction

  pure virtual task run();

  // Random traffic: n packets per node from cfg, all queued at once.
  function void queue_random(int unsigned n, bsn_link_pkt_cfg cfg);
    for (int unsigned s = 0; s < env.num_nodes(); s++) begin
      for (int unsigned k = 0; k < n; k++) env.drv[s].push(env.rand_pkt(s, cfg));
    end
  endfunction

  // Clock gating: the idle time of a test, unless +pm_idle gave one.
  function void pm_default_idle(int unsigned t);
    int unsigned v;
    if (!$value$plusargs("pm_idle=%d", v)) env.pm.idle_time = t;
  endfunction

  // Waits until every router is gated, at most timeout cycles; 1 if they all are.
  task pm_wait_all_asleep(int unsigned timeout, output bit ok);
    for (int unsigned c = 0; c < timeout && !env.pm.all_asleep(); c++) env.wait_cycles(1);
    ok = env.pm.all_asleep();
  endtask

  // Gating off until every router runs, then every router's gated-cycle counter against the
  // bench's count since the reset; gating back to idle time t. Returns the gated share.
  task pm_check_counts(string what, output real share);
    int unsigned t;
    t                = env.pm.idle_time;
    env.pm.idle_time = 0;
    env.wait_cycles(30);
    share            = env.pm.check_counts(what);
    env.pm.idle_time = t;
    env.wait_cycles(2);
  endtask

  // Receiver backpressure of one phase: 0 none, 1 light, 2 heavy.
  function void set_backpressure(int unsigned ph);
    foreach (env.rcv[d]) begin
      case (ph)
        0: begin
          env.rcv[d].set_delay(0, 0);
          env.rcv[d].set_stall(0, 1);
        end
        1: begin
          env.rcv[d].set_delay(0, $urandom_range(4));
          env.rcv[d].set_stall(4, 10);
        end
        default: begin
          env.rcv[d].set_delay($urandom_range(2), $urandom_range(10, 3));
          env.rcv[d].set_stall(12, 30);
        end
      endcase
    end
  endfunction
endclass
