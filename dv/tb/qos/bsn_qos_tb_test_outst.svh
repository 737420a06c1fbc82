// bsn_qos_tb_test_outst: outstanding-transaction limits per direction. With a slow subordinate
// (30 to 60 cycles per response) and many requests offered, the count from the dn address
// handshake to the RLAST or B handshake on up never exceeds the limit (model) and reaches it;
// limits changed by commits under traffic (the count is kept across them), then removed.
class bsn_qos_tb_test_outst extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "outst");
  endfunction

  virtual function void configure();
    env.sub.lat_min = 30;
    env.sub.lat_max = 60;
  endfunction

  task run_case(int unsigned rd_max, int unsigned wr_max);
    qos_cfg_t s;
    s = env.set_of(env.dir_set(0, 0, 0, 8'(rd_max), 0, 0), env.dir_set(0, 0, 0, 8'(wr_max), 0, 0));
    env.drv.commit_wait(s);
    // The count is kept across the commit: let it fall below the new limits first.
    env.wait_agent(400);
    env.model.outst_max[0] = env.model.outst[0];
    env.model.outst_max[1] = env.model.outst[1];
    env.wait_agent(3000);
    measure($sformatf(
            "limits read %0d, write %0d: most outstanding read %0d, write %0d",
            rd_max,
            wr_max,
            env.model.outst_max[0],
            env.model.outst_max[1]
            ));
    if (rd_max != 0 && env.model.outst_max[0] != rd_max)
      tb_error($sformatf("read limit %0d never reached (most %0d)", rd_max, env.model.outst_max[0]
               ));
    if (wr_max != 0 && env.model.outst_max[1] != wr_max)
      tb_error($sformatf("write limit %0d never reached (most %0d)", wr_max, env.model.outst_max[1]
               ));
  endtask

  task body();
    env.len_max = 3;
    fork
      env.feed(100000, 100000);
    join_none
    run_case(3, 2);
    run_case(1, 5);
    run_case(8, 1);
    run_case(2, 2);
    run_case(0, 0);
    if (env.model.outst_max[0] <= 8)
      tb_error($sformatf("no limit: only %0d reads outstanding", env.model.outst_max[0]));
    env.stop_feed();
  endtask
endclass
