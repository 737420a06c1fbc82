// cg_rand: router clock gating under random traffic. With the shortest idle time programmed,
// every initiator sends random reads and writes with random gaps (so routers go idle between
// bursts), checked by the scoreboard and the model; the flit monitors check every credit. The
// gated-cycle counters are read before the traffic and after an idle window that follows it:
// no router may count more gated cycles than its link activity allows (a router gates only
// after idle_cycles cycles without a flit or credit), and in the idle window every router must
// gate for all but the idle time and the sleep handshake.
class bsn_test_cg_rand extends bsn_test_pm_base;
  localparam int unsigned IDLE = 1;  // the shortest idle time
  localparam int unsigned WINDOW = 3000;  // idle window, noc_clk cycles
  localparam int unsigned SLACK = 64;  // counter snapshot crossing, noc_clk cycles
  localparam int unsigned SLEEP_MAX = 32;  // sleep handshake allowance, noc_clk cycles

  function new(bsn_top_env env);
    super.new("cg_rand", env, 100);
  endfunction

  virtual function void configure();
    foreach (env.ini[i]) if (i % 2 == 0) env.ini[i].tim.set_heavy_backpressure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 30;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[ $];
    longint unsigned    c0  [];
    longint unsigned    c1  [];
    longint unsigned    c2  [];
    longint             t0;
    longint             t1;
    longint             t2;
    int unsigned        rd;
    measure_period();
    set_idle(IDLE);
    read_idle(rd);
    if (rd != IDLE)
      bsn_tb_log::error(name, $sformatf("PM_IDLE reads %0d after a write of %0d", rd, IDLE));
    t0 = $time;
    read_gated_all(c0);
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].gap_max   = 10 + 40 * (i % 3);
      seqs[i].max_out   = 4 + 4 * (i % 3);
      seqs[i].write_pct = 50;
    end
    run_seqs(seqs);
    env.wait_idle();
    t1 = $time;
    read_gated_all(c1);
    void'(check_gated_bound(c0, c1, t0, $time, SLACK, "random traffic"));
    noc_cycles(WINDOW);
    begin
      bit [15:0] asleep;
      read_asleep(asleep);
      if (asleep != 16'((1 << cfg.num_nodes) - 1))
        bsn_tb_log::error(name, $sformatf("PM_STATUS.ASLEEP %04h in the idle window", asleep));
    end
    t2 = $time;
    read_gated_all(c2);
    void'(check_gated_bound(c1, c2, t1, $time, SLACK, "idle window"));
    foreach (c2[r]) begin
      longint d = longint'(c2[r] - c1[r]);
      $display("MEASURE cg_rand router %0d gated %0d cycles in traffic, %0d in the idle window", r,
               c1[r] - c0[r], d);
      if (d < longint'(WINDOW - IDLE - SLEEP_MAX))
        bsn_tb_log::error(
            name, $sformatf(
            "router %0d gated only %0d of the %0d idle cycles (idle time %0d)", r, d, WINDOW, IDLE
            ));
    end
    // Traffic after the idle window wakes the routers again.
    all_traffic(txns / 4 + 1, seqs);
    run_seqs(seqs);
  endtask
endclass
