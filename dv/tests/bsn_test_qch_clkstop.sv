// qch_clkstop: noc_clk stopped while the fabric is quiesced. Every initiator runs random reads
// and writes with router clock gating on (PM_IDLE 4, so routers may be asleep when the clock
// stops); in each round the clock controller requests quiescence (no deny bound), and once the
// interface is in Q_STOPPED the harness stops noc_clk for STOP_CYCLES periods of time, restarts
// it, and the controller exits after HOLD more cycles. While stopped, noc_clk must show no edge
// and QACCEPTn and QDENY stay low; after the restart the interface is still in Q_STOPPED; after
// the exit traffic resumes. The model checks every transaction, the Q-Channel monitor and the
// checkers every step (integration guide, fabric quiesce: stopping and restarting noc_clk in
// QUIESCED loses nothing).
class bsn_test_qch_clkstop extends bsn_test_pm_base;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned STOP_CYCLES = 500;  // noc_clk periods of time with the clock stopped
  localparam int unsigned HOLD = 50;  // noc_clk cycles in Q_STOPPED after the restart
  int unsigned     n_stopped;
  int unsigned     n_resumed;
  longint unsigned noc_edges;

  function new(bsn_top_env env);
    super.new("qch_clkstop", env, 60);
  endfunction

  virtual function void configure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 30;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  // One stop of noc_clk in Q_STOPPED; returns 1 if the clock stopped and restarted cleanly.
  task stop_clock(int unsigned k, output bit ok);
    longint unsigned e0;
    ok                       = 1'b1;
    env.ctl_vif.noc_clk_stop = 1'b1;
    // The clock stops at its next falling edge, within one period.
    #(2 * period);
    e0 = noc_edges;
    #(STOP_CYCLES * period);
    if (noc_edges != e0) begin
      ok = 1'b0;
      bsn_tb_log::error(
          name, $sformatf(
          "round %0d: %0d noc_clk edges while the harness held it stopped", k, noc_edges - e0));
    end
    if (env.ctl_vif.qaccept_n !== 1'b0 || env.ctl_vif.qdeny !== 1'b0) begin
      ok = 1'b0;
      bsn_tb_log::error(name, $sformatf(
                        "round %0d: QACCEPTn=%b QDENY=%b while the clock was stopped",
                        k,
                        env.ctl_vif.qaccept_n,
                        env.ctl_vif.qdeny
                        ));
    end
    env.ctl_vif.noc_clk_stop = 1'b0;
    noc_cycles(HOLD);
    if (env.qch.mon.state != Q_STOPPED) begin
      ok = 1'b0;
      bsn_tb_log::error(name, $sformatf(
                        "round %0d: Q-Channel in %s after the clock restarted, expected Q_STOPPED",
                        k,
                        env.qch.mon.state.name()
                        ));
    end
  endtask

  virtual task body();
    bsn_top_traffic_seq seqs [$];
    bit                 done;
    if (!have_qch()) return;
    measure_period();
    fork
      forever begin
        @(posedge env.noc_cif.clk);
        noc_edges++;
      end
    join_none
    set_q_bound(0);
    set_idle(4);
    all_traffic(txns, seqs);
    foreach (seqs[i]) seqs[i].gap_max = 8;
    fork
      begin
        run_seqs(seqs);
        done = 1'b1;
      end
    join_none
    for (int unsigned k = 0; k < ROUNDS && !done; k++) begin
      qch_result_e r;
      int unsigned hs;
      bit          ok;
      noc_cycles($urandom_range(200, 1200));
      q_request(r);
      if (r != QCH_ACCEPTED) begin
        bsn_tb_log::error(name, $sformatf(
                          "round %0d: quiescence request %s, expected accepted", k, r.name()));
        if (r == QCH_DENIED) q_exit();
        continue;
      end
      noc_cycles(20);
      stop_clock(k, ok);
      if (ok) n_stopped++;
      hs = env.sb.n_rd + env.sb.n_wr;
      q_exit();
      for (int unsigned c = 0; c < 20000 && env.sb.n_rd + env.sb.n_wr == hs && !done; c++)
      noc_cycles(1);
      if (env.sb.n_rd + env.sb.n_wr != hs) n_resumed++;
      else if (!done) bsn_tb_log::error(name, $sformatf("round %0d: no traffic after the exit", k));
    end
    while (!done) noc_cycles(1);
    set_idle(0);
  endtask

  virtual function void check();
    $display("%s",
             $sformatf(
                 "MEASURE qch_clkstop %0d clock stops of %0d periods in Q_STOPPED, %0d resumed",
                 n_stopped, STOP_CYCLES, n_resumed));
    if (n_stopped == 0) bsn_tb_log::error(name, "noc_clk was never stopped while quiesced");
  endfunction
endclass
