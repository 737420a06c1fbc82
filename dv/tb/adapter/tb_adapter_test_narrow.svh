// Test narrow: every burst narrower than the agent width (on a 32-bit agent: 8- and 16-bit
// beats), mostly INCR at unaligned addresses, random strobes, modifiable and non-modifiable
// (packed and unpacked on an upsizer; narrow pass-through on a downsizer).
class tb_adapter_test_narrow extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn          = 1500;
    cfg.narrow_pct     = 100;
    cfg.incr_weight    = 70;
    cfg.wrap_weight    = 15;
    cfg.fixed_weight   = 15;
    cfg.unaligned_pct  = 70;
    cfg.full_strb_pct  = 30;
    cfg.modifiable_pct = 50;
    cfg.long_pct       = 5;
    cfg.max_short_len  = 31;
  endfunction

  virtual function void check();
    require(env.n_narrow == env.n_launched, "only narrow bursts");
    require(env.n_unaligned > 0, "unaligned narrow bursts");
    if (cfg.agent_bytes < cfg.ni_bytes) require(env.n_packed > 0, "packed narrow bursts");
  endfunction
endclass
