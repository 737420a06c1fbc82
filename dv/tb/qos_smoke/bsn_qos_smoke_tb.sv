// Bring-up test of bsn_qos_regulator (128-bit port, agent clock 1.6 ns, apb_clk 10 ns).
//
// The regulator sits between a random AXI4 manager (up) and a subordinate model (dn); a driver
// in the register block's role commits sets and clears counters; the bound checker runs.
// Tests (+test=): qos_pass (all-zero set: every request passes, counters exact, nothing held),
// qos_rate (token buckets: the depth + rate * T bound on every interval, admitted rate at least
// 0.9 of the set rate, printed as MEASURE lines), qos_outst (outstanding limits reached and never
// exceeded), qos_urg (AxQOS override and urgency escalation, event count), qos_commit (commits
// and clears while write bursts are in progress, then exact counters), qos_latency (added cycles
// of a read: none disabled or with a full bucket, at most one below full, as MEASURE lines).
// Each test ends with the snapshot counters compared with the monitor's tallies. Prints one
// TEST PASSED or TEST FAILED.
module bsn_qos_smoke_tb;
  import bsn_qos_pkg::*;
  import bsn_qos_smoke_pkg::*;

  localparam int unsigned AgentHalf = 800;
  localparam int unsigned ApbHalf = 5000;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam real MinRateShare = 0.9;

  logic  agent_clk = 1'b0;
  logic  apb_clk = 1'b0;
  logic  rst = 1'b1;
  string test;

  always #(AgentHalf) agent_clk = ~agent_clk;
  always #(ApbHalf) apb_clk = ~apb_clk;

  bsn_qos_smoke_clk_if ck ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) up ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) dn ();
  bsn_qos_cfg_if cfg ();

  assign ck.agent_clk = agent_clk;
  assign ck.apb_clk   = apb_clk;

  // Resets synchronous to their clocks, asserted together.
  always @(posedge agent_clk) ck.agent_rst <= rst;
  always @(posedge apb_clk) ck.apb_rst <= rst;

  bsn_qos_regulator #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .agent_clk(agent_clk),
      .agent_rst(ck.agent_rst),
      .up       (up),
      .dn       (dn),
      .apb_clk  (apb_clk),
      .apb_rst  (ck.apb_rst),
      .cfg      (cfg)
  );

  qos_smoke_env env;

  function automatic qos_cfg_t bucket_set(int unsigned rd_rate, int unsigned rd_depth,
                                          int unsigned wr_rate, int unsigned wr_depth);
    qos_cfg_t s = '0;
    s.rd.bucket_en = 1'b1;
    s.rd.rate      = QOS_RATE_W'(rd_rate);
    s.rd.depth     = QOS_DEPTH_W'(rd_depth);
    s.wr.bucket_en = 1'b1;
    s.wr.rate      = QOS_RATE_W'(wr_rate);
    s.wr.depth     = QOS_DEPTH_W'(wr_depth);
    return s;
  endfunction

  function automatic qos_cfg_t random_set();
    qos_cfg_t s = '0;
    s.rd.bucket_en = 1'($urandom);
    s.rd.rate      = QOS_RATE_W'($urandom_range(16'h2000, 16'h0400));
    s.rd.depth     = QOS_DEPTH_W'($urandom_range(4096, 256));
    s.rd.max_outst = QOS_OUTST_W'($urandom_range(4));
    s.rd.ovr_en    = 1'($urandom);
    s.rd.ovr_qos   = 4'($urandom);
    s.wr.bucket_en = 1'($urandom);
    s.wr.rate      = QOS_RATE_W'($urandom_range(16'h2000, 16'h0400));
    s.wr.depth     = QOS_DEPTH_W'($urandom_range(4096, 256));
    s.wr.max_outst = QOS_OUTST_W'($urandom_range(4));
    s.wr.ovr_en    = 1'($urandom);
    s.wr.ovr_qos   = 4'($urandom);
    s.urg_bound    = QOS_URG_BOUND_W'($urandom_range(64));
    s.urg_qos      = 4'($urandom);
    // One set in four is the disabled (all-zero) set.
    if ($urandom_range(3) == 0) s = '0;
    return s;
  endfunction

  task automatic traffic(int unsigned n_rd, int unsigned n_wr);
    env.mgr.n_rd = n_rd;
    env.mgr.n_wr = n_wr;
  endtask

  task automatic test_pass();
    env.mgr.p_ar      = 70;
    env.mgr.p_aw      = 70;
    env.mgr.p_w       = 80;
    env.mgr.p_rready  = 80;
    env.mgr.p_bready  = 80;
    env.sub.p_arready = 60;
    env.sub.p_awready = 60;
    env.sub.p_wready  = 70;
    env.mon.check_qos = 1'b1;
    traffic(400, 400);
    env.wait_idle(100_000);
    env.check_counters("qos_pass");
    if ((env.mon.held[0] != 0) || (env.mon.held[1] != 0)) begin
      fail("qos_pass: the disabled regulator held a request");
    end
  endtask

  task automatic test_rate();
    real      rd_rate;
    real      wr_rate;
    qos_cfg_t s = bucket_set(16'h0800, 512, 16'h0400, 256);
    s.rd.ovr_en  = 1'b1;
    s.rd.ovr_qos = 4'd5;
    env.apply(s);
    env.mon.check_qos = 1'b1;
    env.mon.start_window();
    traffic(300, 200);
    env.wait_idle(200_000);
    rd_rate = env.mon.window_rate(0);
    wr_rate = env.mon.window_rate(1);
    $display("MEASURE make test qos_smoke qos_rate: read %0.3f bytes per cycle, rate 8.000",
             rd_rate);
    $display("MEASURE make test qos_smoke qos_rate: write %0.3f bytes per cycle, rate 4.000",
             wr_rate);
    if (rd_rate < MinRateShare * 8.0) fail($sformatf("qos_rate: read rate %0.3f", rd_rate));
    if (wr_rate < MinRateShare * 4.0) fail($sformatf("qos_rate: write rate %0.3f", wr_rate));
    if (rd_rate > 8.0 + 512.0 / 1000.0) fail($sformatf("qos_rate: read rate %0.3f", rd_rate));
    env.check_counters("qos_rate");
  endtask

  task automatic test_outst();
    qos_cfg_t s = '0;
    s.rd.max_outst  = 8'd2;
    s.wr.max_outst  = 8'd1;
    env.sub.latency = 40;
    env.apply(s);
    env.mon.check_outst = 1'b1;
    env.mon.check_qos   = 1'b1;
    traffic(100, 60);
    env.wait_idle(200_000);
    if ((env.mon.outst_max[0] != 2) || (env.mon.outst_max[1] != 1)) begin
      fail($sformatf(
           "qos_outst: at most %0d/%0d outstanding, limits 2/1",
           env.mon.outst_max[0],
           env.mon.outst_max[1]
           ));
    end
    env.check_counters("qos_outst");
  endtask

  task automatic test_urg();
    int unsigned events;
    qos_cfg_t    s = bucket_set(16'h0100, 256, 16'h0000, 0);
    s.wr.bucket_en = 1'b0;
    s.rd.ovr_en    = 1'b1;
    s.rd.ovr_qos   = 4'd3;
    s.wr.ovr_en    = 1'b1;
    s.wr.ovr_qos   = 4'd7;
    s.urg_bound    = 16'd24;
    s.urg_qos      = 4'd15;
    env.apply(s);
    events            = int'(env.cfg.snap.urg_events);
    env.mon.check_qos = 1'b1;
    traffic(60, 40);
    env.wait_idle(200_000);
    env.check_counters("qos_urg");
    events = (int'(env.cfg.snap.urg_events) - events) & 8'hff;
    $display("qos_urg: %0d escalated reads, %0d escalated writes, %0d events",
             env.mon.escalated[0], env.mon.escalated[1], events);
    if (env.mon.escalated[0] == 0) fail("qos_urg: no read was escalated");
    if (events != ((env.mon.escalated[0] + env.mon.escalated[1]) & 8'hff)) begin
      fail($sformatf(
           "qos_urg: %0d escalation events, expected %0d",
           events,
           env.mon.escalated[0] + env.mon.escalated[1]
           ));
    end
    // Second phase: a small bound and hold times spread around it (outstanding limit one,
    // random response latency), so that requests pass just before, at and after the bound.
    s              = '0;
    s.rd.max_outst = 8'd1;
    s.wr.max_outst = 8'd1;
    s.wr.ovr_en    = 1'b1;
    s.wr.ovr_qos   = 4'd2;
    s.urg_bound    = 16'd3;
    s.urg_qos      = 4'd12;
    env.apply(s);
    env.clear_idle();
    events              = int'(env.cfg.snap.urg_events);
    env.sub.latency     = 0;
    env.sub.latency_max = 8;
    env.mgr.len_max     = 2;
    traffic(300, 300);
    env.wait_idle(200_000);
    env.check_counters("qos_urg bound 3");
    events = (int'(env.cfg.snap.urg_events) - events) & 8'hff;
    $display("qos_urg bound 3: %0d escalated reads, %0d escalated writes, %0d events",
             env.mon.escalated[0], env.mon.escalated[1], events);
    if ((env.mon.escalated[0] == 0) || (env.mon.escalated[1] == 0)) begin
      fail("qos_urg: bound 3: no escalation in a direction");
    end
    if (events != ((env.mon.escalated[0] + env.mon.escalated[1]) & 8'hff)) begin
      fail($sformatf(
           "qos_urg: bound 3: %0d escalation events, expected %0d",
           events,
           env.mon.escalated[0] + env.mon.escalated[1]
           ));
    end
  endtask

  // Added cycles of a read: none with the set disabled or a full bucket; at most one when the
  // bucket is below full and its tokens cover the request.
  task automatic test_latency();
    int unsigned worst                                        [3] = '{0, 0, 0};
    qos_cfg_t    s = bucket_set(16'h0400, 512, 16'h0400, 512);
    for (int phase = 0; phase < 2; phase++) begin
      if (phase == 1) env.apply(s);
      env.clear_idle();
      for (int i = 0; i < 20; i++) begin
        // A 256-byte read with the bucket full, then at once a 16-byte one: 256 bytes left.
        env.mgr.rd_lens = '{15, 0};
        traffic(2, 0);
        env.wait_idle(10_000);
        // Refill: 4 bytes per cycle.
        repeat (200) @(posedge agent_clk);
      end
      for (int i = 0; i < env.mon.added[0].size(); i++) begin
        int unsigned k = (phase == 0) ? 0 : 1 + (i % 2);
        if (env.mon.added[0][i] > worst[k]) worst[k] = env.mon.added[0][i];
      end
    end
    $display("MEASURE make test qos_smoke qos_latency: added cycles %0d disabled, %0d full bucket,",
             worst[0], worst[1]);
    $display("MEASURE make test qos_smoke qos_latency: %0d bucket below full", worst[2]);
    if (worst[0] != 0) fail("qos_latency: the disabled regulator added a cycle");
    if (worst[1] != 0) fail("qos_latency: a full bucket added a cycle");
    if (worst[2] > 1) fail($sformatf("qos_latency: %0d added cycles with tokens", worst[2]));
    env.check_counters("qos_latency");
  endtask

  task automatic test_commit();
    env.mgr.p_w       = 30;
    env.mgr.p_ar      = 60;
    env.mgr.p_aw      = 60;
    // Slow address readiness: commits often arrive while a request waits on dn.
    env.sub.p_arready = 25;
    env.sub.p_awready = 25;
    traffic(1500, 1500);
    for (int i = 0; i < 60; i++) begin
      repeat ($urandom_range(30, 2)) @(posedge apb_clk);
      env.cfg.commit(random_set());
      if ($urandom_range(3) == 0) env.cfg.clear();
    end
    env.cfg.sync(20_000);
    env.wait_idle(400_000);
    env.apply('0);
    env.clear_idle();
    env.mon.check_qos = 1'b1;
    traffic(200, 200);
    env.wait_idle(100_000);
    env.check_counters("qos_commit");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "qos_pass";
    env = new(up, dn, cfg, ck);
    env.run();
    repeat (8) @(posedge apb_clk);
    rst = 1'b0;
    repeat (4) @(posedge apb_clk);
    // The first snapshot after reset: all zero.
    env.cfg.sync(1000);
    case (test)
      "qos_pass": test_pass();
      "qos_rate": test_rate();
      "qos_outst": test_outst();
      "qos_urg": test_urg();
      "qos_commit": test_commit();
      "qos_latency": test_latency();
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge agent_clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
