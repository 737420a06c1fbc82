// Test fixed_wrap: FIXED and WRAP bursts only, all sizes and lengths, FIXED at unaligned
// addresses; on the downsizer wide WRAP bursts of more than 16 NI beats become two INCR parts
// and wide FIXED bursts one INCR part per beat.
class tb_adapter_test_fixed_wrap extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn         = 1500;
    cfg.incr_weight   = 0;
    cfg.wrap_weight   = 50;
    cfg.fixed_weight  = 50;
    cfg.lock_pct      = 0;
    cfg.narrow_pct    = 40;
    cfg.unaligned_pct = 50;
  endfunction

  virtual function void check();
    require(env.n_fixed > 0 && env.n_wrap > 0, "FIXED and WRAP bursts");
    if (cfg.agent_bytes > cfg.ni_bytes) require(env.nchk.n_split > 0, "split bursts");
  endfunction
endclass
