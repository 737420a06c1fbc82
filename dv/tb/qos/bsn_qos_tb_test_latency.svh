// bsn_qos_tb_test_latency: added latency. With the reset set (disabled) a request reaches dn in
// the cycle it shows on up; with enabled sets that never limit (override only; a bucket of the
// highest rate and depth with requests of at most 64 bytes) it reaches dn at most one cycle
// later. Zero-wait subordinate and manager, requests one at a time and back to back.
class bsn_qos_tb_test_latency extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "latency");
  endfunction

  virtual function void configure();
    env.sub.rdy_pct   = 100;
    env.sub.lat_max   = 0;
    env.sub.gap_pct   = 0;
    env.mgr.rdy_pct   = 100;
    env.mgr.gap_pct   = 0;
    env.mgr.w_gap_pct = 0;
  endfunction

  task phase(string what);
    env.model.wait_max[0] = 0;
    env.model.wait_max[1] = 0;
    // One at a time, then back to back.
    for (int i = 0; i < 40; i++) begin
      env.gen(1'b0, 1);
      env.gen(1'b1, 1);
      env.quiesce();
    end
    env.gen(1'b0, 300);
    env.gen(1'b1, 300);
    env.quiesce();
    measure($sformatf(
            "%s: longest wait read %0d, write %0d agent cycles",
            what,
            env.model.wait_max[0],
            env.model.wait_max[1]
            ));
  endtask

  task body();
    qos_cfg_t s;
    env.len_max  = 3;
    env.size_min = 0;
    phase("disabled (bound 0)");
    env.model.prompt[0] = 1'b1;
    env.model.prompt[1] = 1'b1;
    s = env.set_of(env.dir_set(0, 0, 0, 0, 1, 4'h5), env.dir_set(0, 0, 0, 0, 1, 4'ha));
    env.drv.commit_wait(s);
    phase("override only (bound 1)");
    // At most 4 beats of the port width: 64 bytes at 128 bits, below the 255 bytes a cycle.
    s = env.set_of(env.dir_set(1, 16'hffff, 16'hffff, 0, 0, 0),
                   env.dir_set(1, 16'hffff, 16'hffff, 0, 0, 0));
    env.drv.commit_wait(s);
    phase("bucket at the highest rate (bound 1)");
  endtask
endclass
