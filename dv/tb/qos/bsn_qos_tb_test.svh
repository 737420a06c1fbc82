// bsn_qos_tb_test: base of the regulator tests. run() applies the test's settings, starts the
// clocks and the components, resets the unit, runs the body, waits for the traffic to finish,
// compares the counters of a fresh snapshot with the model and prints the one final TEST PASSED
// or TEST FAILED line.
virtual class bsn_qos_tb_test;
  bsn_qos_tb_env env;
  string         name;

  function new(bsn_qos_tb_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  virtual function void configure();
  endfunction

  pure virtual task body();

  task run();
    configure();
    tb_info($sformatf(
            "test %s: build %s, DATA_W %0d, agent_clk %0d ps, apb_clk %0d ps",
            name,
            env.build_name,
            env.data_w,
            2 * env.agent_half_ps,
            2 * env.apb_half_ps
            ));
    env.start();
    env.reset();
    body();
    env.quiesce();
    env.check_counters("end of test");
    finish();
  endtask

  function void finish();
    env.report();
    tb_error_summary();
    if (tb_errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors in test %s", tb_errors, name);
      $display("TEST FAILED");
    end
  endfunction

  // One measured figure, naming the make target, build and test.
  function void measure(string what);
    $display("MEASURE make test %s %s: %s", env.build_name, name, what);
  endfunction
endclass
