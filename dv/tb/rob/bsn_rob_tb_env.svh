// bsn_rob_tb_env: the testbench components around one bsn_rob and the clock loop. step() waits
// for a rising edge and calls tick(), which samples the cycle before the edge, lets the
// scoreboard, driver, network model and sink check and record it, and drives the next cycle.
// The watchdogs fail the test beyond cfg.max_cycles, or when work is outstanding and nothing
// was allocated, handed over or retired for cfg.hang_cycles.
class bsn_rob_tb_env;
  bsn_rob_tb_cfg       cfg;
  bsn_rob_tb_port_base port;
  bsn_rob_tb_sb        sb;
  bsn_rob_tb_net       net;
  bsn_rob_tb_req_drv   drv;
  bsn_rob_tb_axi_sink  sink;
  rob_smp_t            s;  // sample of the last completed cycle
  longint              cycle                                     = -1;  // number of that cycle
  bit                  rst_drv                                   = 1'b1;
  bit                  prev_rst                                  = 1'b1;
  int unsigned         txn_count                                 = 0;
  int unsigned         resets                                    = 0;

  function new(bsn_rob_tb_cfg cfg, bsn_rob_tb_port_base port);
    this.cfg  = cfg;
    this.port = port;
    sb        = new(cfg);
    net       = new(cfg, port);
    drv       = new(cfg, port, sb, net);
    sink      = new(cfg, port);
  endfunction

  // A random transaction shaped by the current knobs.
  function bsn_rob_tb_txn rand_txn();
    bsn_rob_tb_txn t;
    t = new(cfg, txn_count++);
    if (!t.randomize()) tb_error("randomize() of a transaction failed");
    return t;
  endfunction

  // A directed transaction; sizes: beats of each part (empty: split at the packet limit). Every
  // part is DECERR exactly when decerr is set; a test may change single parts afterwards.
  function bsn_rob_tb_txn dir_txn(bit write, int unsigned id, int unsigned nbeats, bit decerr,
                                  int unsigned sizes[$] = {});
    bsn_rob_tb_txn t;
    int unsigned   left;
    int unsigned   n;
    t        = new(cfg, txn_count++);
    t.write  = write;
    t.id     = id;
    t.nbeats = nbeats;
    t.decerr = decerr;
    // Exactly the given shape: no random DECERR parts (part_decerr_pct is for random traffic)
    left     = (sizes.size() == 0) ? nbeats : 0;
    while (left > 0) begin
      n = (left > MAX_PKT_BEATS) ? MAX_PKT_BEATS : left;
      sizes.push_back(n);
      left -= n;
    end
    t.set_parts(sizes);
    return t;
  endfunction

  function void send(bsn_rob_tb_txn t);
    drv.push(t);
  endfunction

  function void send_random(int unsigned n);
    for (int unsigned i = 0; i < n; i++) send(rand_txn());
  endfunction

  task step(int unsigned n = 1);
    repeat (n) begin
      port.wait_clk();
      tick();
    end
  endtask

  function void tick();
    cycle++;
    tb_cycle = cycle;
    port.sample(s);
    port.put_rst(rst_drv);
    if (s.rst) begin
      drv.flush();
      net.flush();
      net.prev_rst = 1'b1;
      sb.flush();
      sink.flush();
      prev_rst = 1'b1;
      port.put_alloc(1'b0, 1'b0, 0, 0, 0, 1'b0, 1'b0, 1);
      port.put_lerr(1'b0, 0);
      port.put_flit(1'b0, FLIT_BODY, VC_RSP_ESCAPE, '0, '0);
      sink.drive(cycle);
      return;
    end
    if (prev_rst) check_after_reset();
    prev_rst = 1'b0;
    sb.check_offer(s, cycle);
    drv.observe(s, cycle);
    net.observe(s, cycle);
    sb.check_retire(s, cycle);
    sb.check_r(s, cycle);
    sb.check_b(s, cycle);
    sink.observe(s, cycle);
    drv.drive(cycle);
    net.drive(cycle);
    sink.drive(cycle);
    watchdog();
  endfunction

  // First cycle with rst low: every slot free, slot 0 offered, no output valid.
  function void check_after_reset();
    if (!s.free_valid || s.free_slot != 0) begin
      tb_error($sformatf(
               "first cycle after reset: free_valid = %0d, free_slot = %0d (%s)",
               s.free_valid,
               s.free_slot,
               "expected 1 and 0"
               ), "after_reset");
    end
    if (s.rvalid || s.bvalid || s.retire_r_valid || s.retire_b_valid || s.crd_valid) begin
      tb_error($sformatf(
               "first cycle after reset: rvalid %0d bvalid %0d retire %0d/%0d crd %0d",
               s.rvalid,
               s.bvalid,
               s.retire_r_valid,
               s.retire_b_valid,
               s.crd_valid
               ), "after_reset");
    end
  endfunction

  function void watchdog();
    longint last;
    last = sb.last_progress;
    if (net.last_flit_cycle > last) last = net.last_flit_cycle;
    if (cycle >= cfg.max_cycles) fail_now($sformatf("watchdog: cycle limit %0d", cfg.max_cycles));
    if (!idle() && cycle - last > cfg.hang_cycles) begin
      fail_now($sformatf(
               "watchdog: no progress for %0d cycles with work outstanding", cfg.hang_cycles));
    end
  endfunction

  function void fail_now(string msg);
    tb_error(msg);
    $display("INFO  driver: %0d transactions waiting or allocating; network idle %0d",
             drv.pending(), net.idle());
    sb.report_outstanding();
    report();
    $finish;
  endfunction

  function void report();
    sb.print_stats();
    $display(
        "INFO  driver: %0d allocations, %0d cycles stalled on a full buffer, %0d on the ID tracker",
        drv.allocs, drv.full_stalls, drv.trk_stalls);
    $display(
        "INFO  network: %0d flits (VC2 %0d, VC3 %0d), %0d credits, %0d multi-packet read slots",
        net.flits, net.vc_flits[0], net.vc_flits[1], net.credits, net.pkts_multi);
    tb_error_summary();
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
  endfunction

  function bit idle();
    return drv.idle() && net.idle() && sb.all_done();
  endfunction

  task wait_idle();
    while (!idle()) step();
  endtask

  // Wait until cond_cycles of quiet, then the end-of-test checks: everything retired, every slot
  // free and slot 0 offered, no output valid, nothing left in the models.
  task finish_check();
    wait_idle();
    step(20);
    if (!s.free_valid || s.free_slot != 0) begin
      tb_error($sformatf(
               "end of test: free_valid = %0d, free_slot = %0d (expected 1 and 0)",
               s.free_valid,
               s.free_slot
               ));
    end
    if (s.rvalid || s.bvalid) tb_error("end of test: rvalid or bvalid still high");
    if (!drv.idle()) tb_error("end of test: transactions left in the driver");
    if (!net.idle()) tb_error("end of test: responses left in the network model");
    sb.final_check();
  endtask

  task reset(int unsigned n);
    rst_drv = 1'b1;
    port.put_rst(1'b1);
    for (int unsigned i = 0; i < n; i++) begin
      if (i == n - 1) rst_drv = 1'b0;
      step();
    end
    resets++;
  endtask
endclass
