// qch_clkstop_qactive: QACTIVE from an agent request while noc_clk is stopped (integration
// guide, fabric quiesce: in QUIESCED the SoC may stop noc_clk, and qactive shows the pending agent
// requests, the condition on which the SoC's clock controller exits; AMBA Low Power Interface
// specification, Q-Channel: QACTIVE may be driven asynchronously, and a device whose clock is
// stopped must still be able to raise it). For each initiator whose agent clock is not noc_clk
// (edge-pair initiator 2; every server-mesh initiator; +qa_ini=<n> runs initiator n alone), on
// an idle fabric: the request is accepted (QACCEPTn low) and QACTIVE is low; the harness stops
// noc_clk (held low); QACTIVE stays low for IDLE_CHK agent cycles; the initiator, whose agent
// clock keeps running, raises ARVALID with one read (AxLEN 0, the port width, own page of
// target 0, ID 1) and holds it; QACTIVE must rise within QACTIVE_MAX agent cycles of ARVALID,
// while noc_clk shows no edge; the test watches HOLD agent cycles in all (a QACTIVE that never
// rises is reported with that count). Then noc_clk restarts, the controller exits (QREQn high)
// and the read must complete within RSP_MAX agent cycles with the data the reference model
// expects. Not covered: a synchronous initiator (edge-pair initiators 0 and 1), whose port clock
// is noc_clk itself in the harness, so it stops with it and its agent cannot present a request
// while noc_clk is stopped.
class bsn_test_qch_clkstop_qactive extends bsn_test_pm_base;
  localparam int unsigned IDLE_CHK = 50;  // agent cycles with noc_clk stopped, nothing pending
  localparam int unsigned QACTIVE_MAX = 8;  // agent cycles from ARVALID high to QACTIVE high
  localparam int unsigned HOLD = 200;  // agent cycles watched with the read pending
  localparam int unsigned RSP_MAX = 5000;  // agent cycles from the exit to the read's end
  longint unsigned noc_edges;
  int unsigned     n_rounds;
  int unsigned     n_raised;

  function new(bsn_top_env env);
    super.new("qch_clkstop_qactive", env, 1);
  endfunction

  // One round at initiator i.
  task round(int unsigned i);
    bsn_top_traffic_seq       s = env.traffic(i, 0);
    bit                 [2:0] size = 3'(bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(i)));
    bsn_axi_txn               t;
    qch_result_e              r;
    longint unsigned          e0;
    bit                       ok;
    int unsigned              n = 0;
    int unsigned              seen = 0;
    env.wait_idle(100000, 20);
    q_request(r);
    if (r != QCH_ACCEPTED) begin
      bsn_tb_log::error(name, $sformatf("initiator %0d: request on an idle fabric %s", i, r.name()
                        ));
      if (r == QCH_DENIED) q_exit();
      return;
    end
    noc_cycles(20);
    if (env.ctl_vif.qactive !== 1'b0)
      bsn_tb_log::error(name, $sformatf("initiator %0d: QACTIVE high when quiesced and idle", i));
    // The clock stops at its next falling edge, within one period.
    env.ctl_vif.noc_clk_stop = 1'b1;
    #(2 * period);
    e0 = noc_edges;
    for (int unsigned c = 0; c < IDLE_CHK; c++) begin
      if (env.ctl_vif.qactive !== 1'b0) begin
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: QACTIVE high with noc_clk stopped and nothing pending", i
                          ));
        break;
      end
      s.wait_cycles(1);
    end
    t = s.directed(AXI_RD, env.model.own_page(i, 0), 8'd0, size, 1'b0, 8'd1);
    s.place(t, ok, 1'b1);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf("initiator %0d: %s not admitted", i, t.sprint()));
      env.ctl_vif.noc_clk_stop = 1'b0;
      q_exit();
      return;
    end
    s.send_one(t);
    while (env.ini[i].drv.vif.arvalid !== 1'b1 && n < HOLD) begin
      s.wait_cycles(1);
      n++;
    end
    if (env.ini[i].drv.vif.arvalid !== 1'b1)
      bsn_tb_log::error(name, $sformatf("initiator %0d: the agent did not raise ARVALID", i));
    n = 0;
    while (env.ctl_vif.qactive !== 1'b1 && n < HOLD) begin
      s.wait_cycles(1);
      n++;
    end
    if (env.ctl_vif.qactive !== 1'b1)
      bsn_tb_log::error(name, $sformatf(
                        "initiator %0d: QACTIVE low %0d agent cycles after ARVALID rose %s",
                        i,
                        HOLD,
                        "with noc_clk stopped"
                        ));
    else if (n > QACTIVE_MAX)
      bsn_tb_log::error(
          name, $sformatf(
          "initiator %0d: QACTIVE rose %0d agent cycles after ARVALID, limit %0d", i, n, QACTIVE_MAX
          ));
    else begin
      n_raised++;
      $display("MEASURE qch_clkstop_qactive initiator %0d QACTIVE %0d agent cycles after ARVALID",
               i, n);
    end
    if (noc_edges != e0)
      bsn_tb_log::error(
          name, $sformatf(
          "initiator %0d: %0d noc_clk edges while the harness held it stopped", i, noc_edges - e0));
    if (t.t_done != 0)
      bsn_tb_log::error(name, $sformatf("initiator %0d: read completed while noc_clk was stopped", i
                        ));
    env.ctl_vif.noc_clk_stop = 1'b0;
    noc_cycles(20);
    q_exit();
    s.wait_done(t, RSP_MAX);
    noc_cycles(50);
    if (env.ctl_vif.qactive !== 1'b0)
      bsn_tb_log::error(name, $sformatf("initiator %0d: QACTIVE high after the exit and drain", i));
    n_rounds++;
  endtask

  virtual task body();
    int unsigned one;
    if (!have_qch()) return;
    measure_period();
    fork
      forever begin
        @(posedge env.noc_cif.clk);
        noc_edges++;
      end
    join_none
    set_q_bound(0);
    if ($value$plusargs("qa_ini=%d", one)) round(one);
    else for (int unsigned i = 0; i < cfg.num_ini; i++) if (!cfg.ini_sync(i)) round(i);
  endtask

  virtual function void check();
    $display("MEASURE qch_clkstop_qactive %0d rounds, QACTIVE raised in %0d", n_rounds, n_raised);
    if (n_rounds == 0) bsn_tb_log::error(name, "no round ran (no asynchronous initiator)");
  endfunction
endclass
