// pm_phases: flits that reach a router in every phase of its sleep handshake (router document,
// clock-gating section), with the idle time T (default 2). Target router R = (1, 1). For each
// source (R's own NI, the NI of R's west neighbour: R's W input, and the NI of (0, 0): R's S
// input over two hops) and each delay d of 0 to T + 40 cycles: a 3-flit packet P1 to R's node,
// then after d cycles a 3-flit packet P2 from the same source, so that P2 reaches R while it is
// busy, idle before its request, in REQ before and after acknowledgements, gated (P2 wakes it) and
// in RELEASE; R's local receiver returns credits after 0 to 3 cycles, so R's last credit returns
// just before its request. The scoreboard checks every packet, the bench's accounting every
// router (no flit or credit in a gated cycle, none on an acknowledged link, the gated-cycle
// counters), and every phase bin of bsn_mesh_pm must be reached.
class bsn_mesh_test_pm_phases extends bsn_mesh_test;
  int unsigned dmax;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned          r;
    int unsigned          srcs  [$];
    real                  share;
    bsn_mesh_pm::pm_bin_e need  [$];
    pm_default_idle(2);
    dmax = env.pm.idle_time + 40;
    r    = env.node(1, 1);
    srcs = '{r, env.node(0, 1), env.node(0, 0)};
    foreach (srcs[i]) begin
      for (int unsigned d = 0; d <= dmax; d++) begin
        bsn_link_pkt p;
        int unsigned dst;
        // R's own NI sends to a neighbour through R; the others send to R's node.
        dst = (srcs[i] == r) ? env.node(0, 1) : r;
        env.rcv[dst].set_delay(0, 3);
        p = env.make_pkt(srcs[i], dst, vc_t'($urandom_range(NUM_VCS - 1)), 3, $urandom_range(3));
        env.drv[srcs[i]].push(p);
        env.wait_cycles(d);
        p = env.make_pkt(srcs[i], dst, vc_t'($urandom_range(NUM_VCS - 1)), 3, $urandom_range(3));
        env.drv[srcs[i]].push(p);
        env.drain(2000);
        env.wait_cycles(env.pm.idle_time + 12);
      end
    end
    env.check_idle_credits();
    pm_check_counts("pm_phases", share);
    env.pm.report();
    $display("MEASURE pm_phases wakeups=%0d gated_share=%0.3f (T=%0d)", env.pm.wakeups(), share,
             env.pm.idle_time);
    need = '{
        bsn_mesh_pm::BIN_RUN_IDLE,
        bsn_mesh_pm::BIN_REQ_NOACK,
        bsn_mesh_pm::BIN_AFTER_ACK,
        bsn_mesh_pm::BIN_RELEASE,
        bsn_mesh_pm::BIN_WAKE_SLEEP,
        bsn_mesh_pm::BIN_WAKE_REQ,
        bsn_mesh_pm::BIN_CRD_BEFORE_REQ,
        bsn_mesh_pm::BIN_CRD_NBR_REQ
    };
    env.pm.require(need);
  endtask
endclass
