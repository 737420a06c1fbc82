// bsn_rob_tb_test: base of the reorder-buffer tests. run() sets the knobs (configure), resets
// the unit, runs the test body, waits until everything has retired, makes the end-of-test
// checks and prints the one final TEST PASSED or TEST FAILED line.
virtual class bsn_rob_tb_test;
  bsn_rob_tb_env env;
  bsn_rob_tb_cfg cfg;
  string         name;

  function new(bsn_rob_tb_env env, string name);
    this.env  = env;
    this.cfg  = env.cfg;
    this.name = name;
  endfunction

  virtual function void configure();
  endfunction

  pure virtual task body();

  task run();
    configure();
    cfg.apply_plusargs();
    $display(
        "INFO  test %s: ENTRIES %0d FLIT_W %0d ID_W %0d STREAMS %0d, %0d transactions, %0d IDs",
        name, cfg.entries, cfg.flit_w, cfg.id_w, cfg.streams, cfg.num_txns, cfg.num_ids);
    env.reset(4);
    body();
    env.finish_check();
    env.report();
  endtask

  // Step until every part of t is allocated.
  task wait_allocated(bsn_rob_tb_txn t);
    while (!t.all_allocated()) env.step();
  endtask

  task wait_done(bsn_rob_tb_txn t);
    while (!t.done) env.step();
  endtask

  task wait_sent(bsn_rob_tb_txn t);
    while (!env.net.txn_sent(t)) env.step();
  endtask

  // Step until the driver has allocated everything it was given.
  task wait_driver();
    while (env.drv.pending() > 0) env.step();
  endtask

  task wait_retired(bsn_rob_tb_txn t);
    foreach (t.parts[i]) while (!t.parts[i].retired) env.step();
  endtask

  // A measured figure against its target from the specification; above the target fails.
  function void measure(string key, longint value, longint target, string unit = "cycles");
    $display("MEASURE %s=%0d %s (target <= %0d)", key, value, unit, target);
    if (value > target) tb_error($sformatf("%s = %0d above its target %0d", key, value, target));
  endfunction
endclass
