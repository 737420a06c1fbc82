// bsn_qos_tb_test_passthru: a disabled regulator (the reset set, then a committed all-zero set)
// passes every request with no added cycle, its AxQOS unchanged, and W, R and B unchanged, under
// random backpressure on every channel of both ports; the byte counters count every request and
// the stall counters stay zero.
class bsn_qos_tb_test_passthru extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "passthru");
  endfunction

  task body();
    env.len_max = 15;
    env.gen(1'b0, 600);
    env.gen(1'b1, 600);
    env.quiesce();
    env.check_counters("reset set");
    env.drv.commit_wait('0);
    env.mgr.rdy_pct = 50;
    env.sub.rdy_pct = 50;
    env.gen(1'b0, 600);
    env.gen(1'b1, 600);
  endtask
endclass
