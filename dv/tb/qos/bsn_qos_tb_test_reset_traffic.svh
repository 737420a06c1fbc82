// bsn_qos_tb_test_reset_traffic: reset of both domains under traffic, with an enabled set and a
// commit possibly in flight. After each reset the applied set is the all-zero one (requests pass
// with no added cycle and their own AxQOS), the snapshots show zero epochs and counters that
// count only the traffic since the reset, and a new commit applies normally.
class bsn_qos_tb_test_reset_traffic extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "reset_traffic");
  endfunction

  task body();
    qos_cfg_t s;
    for (int round = 0; round < 4; round++) begin
      s = env.set_of(
          env.dir_set(
              1, env.rate_of(env.bus_bytes * 0.2), 16'(512), 3, 1, 4'h9
          ),
          env.dir_set(
              1, env.rate_of(env.bus_bytes * 0.3), 16'(128), 2, 1, 4'h2
          ),
          16'd30,
          4'hf
      );
      env.drv.commit_wait(s);
      fork
        env.feed(100000, 100000);
      join_none
      env.wait_agent($urandom_range(3000, 500));
      if (round % 2 == 1) begin
        // A commit in flight at the reset.
        fork
          env.drv.commit(env.set_of(
                         env.dir_set(0, 0, 0, 1, 1, 4'h1), env.dir_set(0, 0, 0, 1, 1, 4'h1)));
        join_none
        env.wait_agent($urandom_range(20, 1));
      end
      env.feed_stop = 1'b1;
      env.reset();
      // The reset set: pass-through, snapshots from zero.
      env.gen(1'b0, 200);
      env.gen(1'b1, 200);
      env.quiesce();
      env.check_counters($sformatf("after reset %0d", round));
    end
  endtask
endclass
