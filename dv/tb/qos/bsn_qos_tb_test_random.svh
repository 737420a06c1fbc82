// bsn_qos_tb_test_random: random setting sets (bucket on or off, random rates, depths, limits,
// overrides, bounds), committed at random times under random traffic with heavy backpressure on
// every channel, with clears in between; every check of the model and both AXI checkers runs
// throughout, and the counters are compared with traffic stopped after each round.
class bsn_qos_tb_test_random extends bsn_qos_tb_test;
  int unsigned rounds = 12;

  function new(bsn_qos_tb_env env);
    super.new(env, "random");
  endfunction

  virtual function void configure();
    env.mgr.rdy_pct   = 50;
    env.mgr.gap_pct   = 40;
    env.mgr.w_gap_pct = 40;
    env.sub.rdy_pct   = 50;
    env.sub.gap_pct   = 40;
    env.sub.lat_max   = 40;
  endfunction

  function qos_dir_cfg_t rand_dir();
    return env.dir_set(
        $urandom_range(
            1, 0
        ),
        16'($urandom_range(
            16'h0800, 16'h0008
        )),
        16'($urandom_range(
            8192, 1
        )),
        8'($urandom_range(
            8, 0
        )),
        $urandom_range(
            1, 0
        ),
        4'($urandom)
    );
  endfunction

  task body();
    int unsigned n_rounds;
    if (!$value$plusargs("rounds=%d", n_rounds)) n_rounds = rounds;
    env.len_max = 15;
    for (int r = 0; r < n_rounds; r++) begin
      qos_cfg_t s;
      s = env.set_of(
          rand_dir(),
          rand_dir(),
          ($urandom_range(
              1, 0
          ) ? 16'($urandom_range(
              200, 1
          )) : 16'd0),
          4'($urandom)
      );
      if ($urandom_range(3, 0) == 0) s = '0;
      fork
        env.feed(400, 400);
      join_none
      env.wait_agent($urandom_range(2000, 10));
      env.drv.commit_wait(s);
      if ($urandom_range(2, 0) == 0) begin
        env.model.clear_begin();
        env.drv.clear_wait();
        env.model.clear_end();
      end
      env.wait_agent($urandom_range(2000, 10));
      // Release any limit so the round drains.
      env.drv.commit_wait('0);
      env.feed_stop = 1'b1;
      env.quiesce();
      env.check_counters($sformatf("round %0d", r));
    end
  endtask
endclass
