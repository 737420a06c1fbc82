// Base of the adapter tests: configure() sets the knobs, body() runs the traffic, check() adds
// the test's own requirements (for example that the case it targets occurred).
class tb_adapter_test;
  tb_adapter_env env;
  tb_adapter_cfg cfg;

  function new(tb_adapter_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  virtual function void configure();
  endfunction

  virtual task body();
    env.run_traffic(cfg.n_txn);
    env.wait_idle();
  endtask

  virtual function void check();
  endfunction

  // A requirement of the test itself; failing it fails the test.
  function void require(bit cond, string what);
    if (!cond) tb_adapter_log::error("test", {"not exercised: ", what});
  endfunction
endclass
