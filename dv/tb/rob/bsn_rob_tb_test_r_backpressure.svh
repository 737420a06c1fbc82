// r_backpressure: random traffic against heavy R and B backpressure: ready at 20 percent with
// stalls of up to 400 cycles, then almost no stalls but ready at 50 percent, so the R and B
// output queues run full and empty often while responses keep arriving out of order.
class bsn_rob_tb_test_r_backpressure extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "r_backpressure");
  endfunction

  virtual function void configure();
    cfg.num_txns      = 1200;
    cfg.num_ids       = cfg.streams + 2;
    cfg.write_pct     = 40;
    cfg.max_beats     = 32;
    cfg.decerr_pct    = 5;
    cfg.rsp_delay_max = 150;
    cfg.rready_pct    = 20;
    cfg.bready_pct    = 20;
    cfg.stall_pct     = 2;
    cfg.stall_max     = 400;
    cfg.max_cycles    = 3000000;
  endfunction

  virtual task body();
    env.send_random(cfg.num_txns);
    env.wait_idle();
    tb_info("long-stall phase done");
    cfg.stall_pct   = 1;
    cfg.stall_max   = 20;
    cfg.rready_pct  = 50;
    cfg.bready_pct  = 50;
    cfg.net_gap_pct = 0;
    env.send_random(cfg.num_txns);
  endtask
endclass
