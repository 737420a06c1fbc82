// bsn_regblock_tb_test: base of the register-block tests. run() applies the test's settings,
// builds the environment, starts the clocks and monitors, resets the unit, runs the body, lets
// the crossings settle, compares every register with the model, and prints the one final
// TEST PASSED or TEST FAILED line.
virtual class bsn_regblock_tb_test;
  bsn_regblock_tb_env env;
  bsn_regblock_tb_cfg cfg;
  string              name;

  function new(bsn_regblock_tb_env env, string name);
    this.env  = env;
    this.cfg  = env.cfg;
    this.name = name;
  endfunction

  // Settings of the test (clocks, knobs), before the environment is built.
  virtual function void configure();
  endfunction

  pure virtual task body();

  task run();
    configure();
    cfg.apply_plusargs();
    env.build();
    begin
      string msg;
      msg = $sformatf(
          "test %s: NUM_INI %0d NUM_TGT %0d MESH %0dx%0d FLIT_W %0d CONFIG_ID %0d",
          name,
          cfg.num_ini,
          cfg.num_tgt,
          cfg.mesh_x,
          cfg.mesh_y,
          cfg.flit_w,
          cfg.config_id
      );
      tb_info({msg, ", ", cfg.clocks_str()});
    end
    if (!env.map_ok) begin
      finish();
      return;
    end
    env.start();
    env.reset();
    body();
    env.settle();
    env.align_apb();
    env.check_all_regs("end of test");
    env.check_irq("end of test");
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

  // A measured figure against its bound; above the bound fails.
  function void measure(string key, longint value, longint bound, string unit);
    $display("MEASURE %s=%0d %s (bound <= %0d)", key, value, unit, bound);
    if (value > bound)
      tb_error($sformatf("%s = %0d %s above its bound %0d", key, value, unit, bound));
  endfunction

  // Read ERR_STATUS, ERR_ADDR_LO/HI and ERR_ID and compare them with an expected event and
  // count (valid = 0: empty log, count 0).
  task check_log(bit valid, decerr_event_t e, int unsigned count, string ctx);
    bsn_regblock_tb_reg        rs;
    logic               [31:0] st;
    logic               [31:0] lo;
    logic               [31:0] hi;
    logic               [31:0] id;
    bit                        ok;
    string                     got;
    string                     want;
    rs = env.map.get("ERR_STATUS");
    env.read_reg("ERR_STATUS", st);
    env.read_reg("ERR_ADDR_LO", lo);
    env.read_reg("ERR_ADDR_HI", hi);
    env.read_reg("ERR_ID", id);
    got = rs.fields_str(st);
    if (rs.get(st, "VALID") != 32'(valid) || rs.get(st, "COUNT") != count) begin
      tb_error($sformatf("%s: ERR_STATUS %s, expected VALID %0d COUNT %0d", ctx, got, valid, count
               ));
    end
    if (!valid) return;
    ok = rs.get(st, "IS_WRITE") == 32'(e.is_write);
    ok &= rs.get(st, "INI") == 32'(e.ini);
    ok &= lo === e.addr[31:0];
    ok &= hi === 32'(e.addr[39:32]);
    ok &= id === 32'(e.id);
    want = event_str(e);
    if (!ok) begin
      tb_error($sformatf("%s: log %s addr %h_%h id %h, expected %s", ctx, got, hi[7:0], lo, id, want
               ));
    end
  endtask
endclass
