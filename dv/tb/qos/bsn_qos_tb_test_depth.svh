// bsn_qos_tb_test_depth: the bucket depth as burst allowance. After an idle time that fills the
// bucket, a burst of requests is admitted at once up to the depth, and the rest at the rate
// (model token bound); a request larger than the depth is admitted as soon as the bucket is full
// and takes the tokens below zero, so that the next request waits for them to come back.
class bsn_qos_tb_test_depth extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "depth");
  endfunction

  virtual function void configure();
    env.sub.rdy_pct   = 100;
    env.sub.lat_max   = 2;
    env.mgr.rdy_pct   = 100;
    env.mgr.gap_pct   = 0;
    env.mgr.w_gap_pct = 0;
  endfunction

  task body();
    qos_cfg_t             s;
    int unsigned          depth;
    bit            [15:0] rate;
    int unsigned          fast;
    bsn_qos_tb_txn        t;
    depth = 32 * env.bus_bytes;
    rate = 16'h0040;  // a quarter byte per cycle
    s = env.set_of(env.dir_set(1, rate, 16'(depth), 0, 0, 0),
                   env.dir_set(1, rate, 16'(depth), 0, 0, 0));
    env.drv.commit_wait(s);
    for (int round = 0; round < 3; round++) begin
      // Fill: idle for longer than depth / rate.
      env.wait_agent(4 * depth + 200);
      // A burst of 16 requests of 4 beats: the first 8 fill the depth.
      fast = 0;
      for (int i = 0; i < 16; i++) begin
        t = env.new_txn(1'b0, 0, 0, 0);
        t.set_len(3, env.max_size, env.bus_bytes);
        env.mgr.send(t);
      end
      env.wait_agent(200);
      if (env.model.adm_n[0] < 8 * (round + 1))
        tb_error($sformatf(
                 "burst after a full bucket: %0d reads admitted, the depth allows 8",
                 env.model.adm_n[0] - 16 * round
                 ));
      env.quiesce();
    end
    // A write larger than the depth (2 * depth bytes), with a full bucket, then one more.
    env.wait_agent(4 * depth + 200);
    t = env.new_txn(1'b1, 0, 0, 0);
    t.set_len(63, env.max_size, env.bus_bytes);
    env.mgr.send(t);
    env.wait_agent(20);
    if (env.model.adm_n[1] != 1 || env.model.last_wait[1] > 1)
      tb_error($sformatf(
               "write of twice the depth: %0d admitted, wait %0d (full bucket: at once)",
               env.model.adm_n[1],
               env.model.last_wait[1]
               ));
    t = env.new_txn(1'b1, 0, 0, 0);
    env.mgr.send(t);
    env.quiesce(200000);
    measure($sformatf(
            "write after one of twice the depth (%0d bytes): wait %0d cycles",
            depth,
            env.model.last_wait[1]
            ));
  endtask
endclass
