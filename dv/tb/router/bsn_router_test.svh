// bsn_router_test: base of the router tests; run() is the test body, started after reset.
virtual class bsn_router_test;
  bsn_router_env env;

  function new(bsn_router_env env);
    this.env = env;
  endfunction

  pure virtual task run();
endclass
