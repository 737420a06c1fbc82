// bsn_qos_tb_test_counters: byte and stall counters and their clear. Traffic under a limiting
// set (bucket and outstanding limit), then exact comparison of the snapshot with the model
// (bytes exactly, stalls within the one admission cycle an enabled set may add); a clear with
// traffic stopped reads zero with a new clear_epoch; more traffic; a clear under traffic reads
// between the counts before and after it; the reset set counts bytes but no stalls.
class bsn_qos_tb_test_counters extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "counters");
  endfunction

  task body();
    qos_cfg_t s;
    env.len_max = 7;
    env.gen(1'b0, 200);
    env.gen(1'b1, 200);
    env.quiesce();
    env.check_counters("reset set");
    s = env.set_of(
        env.dir_set(
            1, env.rate_of(env.bus_bytes * 0.2), 16'(env.bus_bytes * 8), 4, 0, 0
        ),
        env.dir_set(
            1, env.rate_of(env.bus_bytes * 0.3), 16'(256), 2, 0, 0)
    );
    env.drv.commit_wait(s);
    env.gen(1'b0, 300);
    env.gen(1'b1, 300);
    env.quiesce();
    env.check_counters("limiting set");
    // Clear with traffic stopped.
    env.model.clear_begin();
    env.drv.clear_wait();
    env.model.clear_end();
    env.check_counters("after a clear");
    env.gen(1'b0, 300);
    env.gen(1'b1, 300);
    env.quiesce();
    env.check_counters("traffic after the clear");
    // Clear under traffic.
    env.gen(1'b0, 300);
    env.gen(1'b1, 300);
    env.wait_agent(2000);
    env.model.clear_begin();
    env.drv.clear_wait();
    env.model.clear_end();
    env.quiesce();
    env.check_counters("clear under traffic");
    for (int i = 0; i < 20; i++) begin
      env.model.clear_begin();
      env.drv.clear_wait();
      env.model.clear_end();
    end
    env.check_counters("twenty clears (clear_epoch wraps)");
  endtask
endclass
