// bsn_qos_tb_test_urgency: urgency escalation. A slow bucket holds requests for waits spread
// around the bound (random gaps, random sizes): a request whose wait reached urg_bound leaves
// with urg_qos and every other with its override or own AxQOS, exactly at the bound (model);
// escalated requests still wait for their tokens (model token bound); the escalation count of
// the snapshots equals the model's. Several bounds, including 1, and the override on and off.
class bsn_qos_tb_test_urgency extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "urgency");
  endfunction

  task run_case(bit [15:0] bound, bit ovr, bit [15:0] rate, int unsigned n);
    qos_cfg_t s;
    s = env.set_of(
        env.dir_set(
            1, rate, 16'(4 * env.bus_bytes), 0, ovr, 4'h3
        ),
        env.dir_set(
            1, rate, 16'(4 * env.bus_bytes), 0, ovr, 4'h6
        ),
        bound,
        4'hc
    );
    env.drv.commit_wait(s);
    env.mgr.gap_pct = 50;
    env.mgr.gap_max = 2 * bound + 4;
    env.gen(1'b0, n);
    env.gen(1'b1, n);
    env.quiesce();
  endtask

  task body();
    env.len_max = 3;
    // rate: bytes per cycle in 8.8; 4 beats of the port at 1/8 of the port per cycle: 32 cycles
    run_case(16'd20, 1'b1, env.rate_of(env.bus_bytes / 8.0), 300);
    run_case(16'd1, 1'b0, env.rate_of(env.bus_bytes / 4.0), 300);
    run_case(16'd2, 1'b1, env.rate_of(env.bus_bytes / 2.0), 300);
    run_case(16'd60, 1'b0, env.rate_of(env.bus_bytes / 16.0), 200);
    measure($sformatf(
            "escalations %0d; waits exactly at the bound %0d, one below %0d",
            env.model.urg_exp,
            env.model.n_at_bound,
            env.model.n_below_bound
            ));
    if (env.model.n_at_bound == 0 || env.model.n_below_bound == 0)
      tb_error("no request waited exactly the bound or one cycle less: boundary not exercised");
  endtask
endclass
