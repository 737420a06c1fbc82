// pm_wake2: two transmitters wake one gated router in one cycle and in adjacent cycles (router
// document, clock-gating race rules: any number of wakes, in any order, wake the router once).
// Idle time T (default 1). Target R = (1, 1); its west neighbour (0, 1) and south neighbour
// (1, 0), each gated as well, get one packet for R's node from their NIs with an offset of -2
// to +2 cycles, so their wakes reach R together or one or two cycles apart (R must wake exactly
// once per round); then R's own NI and its west neighbour's NI, offset -6 to +2 cycles (packets
// to R's west and south neighbours; the neighbour's wake comes after its own wake, so R may
// sleep again between them). Before each round every router must be gated. The scoreboard
// checks every packet; the same-cycle and adjacent-cycle wake bins must be reached.
class bsn_mesh_test_pm_wake2 extends bsn_mesh_test;
  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  // Packets from a and b, b offset o cycles after a (before it when o < 0).
  task round(int unsigned a, int unsigned da, int unsigned b, int unsigned db, int o);
    bsn_link_pkt pa;
    bsn_link_pkt pb;
    pa = env.make_pkt(a, da, vc_t'($urandom_range(NUM_VCS - 1)), 2, $urandom_range(3));
    pb = env.make_pkt(b, db, vc_t'($urandom_range(NUM_VCS - 1)), 2, $urandom_range(3));
    if (o < 0) begin
      env.drv[b].push(pb);
      env.wait_cycles(-o);
      env.drv[a].push(pa);
    end else begin
      env.drv[a].push(pa);
      env.wait_cycles(o);
      env.drv[b].push(pb);
    end
    env.drain(2000);
  endtask

  virtual task run();
    int unsigned          r;
    int unsigned          w;
    int unsigned          s;
    real                  share;
    bsn_mesh_pm::pm_bin_e need  [$];
    pm_default_idle(1);
    r = env.node(1, 1);
    w = env.node(0, 1);
    s = env.node(1, 0);
    for (int k = 0; k < 2; k++) begin
      for (int o = (k == 0) ? -2 : -6; o <= 2; o++) begin
        bit              ok;
        longint unsigned w0;
        pm_wait_all_asleep(500, ok);
        if (!ok) tb_error($sformatf("pm_wake2: not every router gated before round %0d/%0d", k, o));
        w0 = env.pm.n_wakeups[r];
        if (k == 0) round(w, r, s, r, o);
        else round(r, w, w, s, o);
        if ((k == 0) ? (env.pm.n_wakeups[r] != w0 + 1) : (env.pm.n_wakeups[r] == w0)) begin
          tb_error($sformatf(
                   "pm_wake2: round %0d/%0d: router %0d woke %0d times",
                   k,
                   o,
                   r,
                   env.pm.n_wakeups[r] - w0
                   ));
        end
      end
    end
    env.wait_cycles(20);
    env.check_idle_credits();
    pm_check_counts("pm_wake2", share);
    env.pm.report();
    $display("MEASURE pm_wake2 wakeups=%0d gated_share=%0.3f (T=%0d)", env.pm.wakeups(), share,
             env.pm.idle_time);
    need = '{bsn_mesh_pm::BIN_WAKE_SLEEP, bsn_mesh_pm::BIN_WAKE2_SAME, bsn_mesh_pm::BIN_WAKE2_ADJ};
    env.pm.require(need);
  endtask
endclass
