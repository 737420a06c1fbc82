// Test slow_noc: the err_log and lo_cap checks with noc_clk at 50 MHz, slower than apb_clk
// (100 MHz), so that both crossings run with the slow clock on the other side. The loop counts
// are reduced; every check is the same as in those tests.
class bsn_regblock_tb_test_slow_noc extends bsn_regblock_tb_test;
  function new(bsn_regblock_tb_env env);
    super.new(env, "slow_noc");
  endfunction

  virtual function void configure();
    cfg.noc_half_ps   = 10000;
    cfg.noc_offset_ps = 1700;
  endfunction

  virtual task body();
    bsn_regblock_tb_test_err_log el;
    bsn_regblock_tb_test_lo_cap  lc;
    el          = new(env, "slow_noc");
    el.n_single = 16;
    el.n_multi  = 12;
    el.n_stream = 4;
    el.n_stale  = 12;
    el.body();
    lc          = new(env, "slow_noc");
    lc.n_single = 16;
    lc.n_burst  = 8;
    lc.n_triple = 32;
    lc.n_gap    = 24;
    lc.body();
  endtask
endclass
