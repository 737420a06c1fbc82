// Test long_bursts: INCR bursts of 128 to 256 beats, most of them exactly 256 (full size, so
// 4 KB at 128 bits), some narrow, plus WRAP of 16 beats; on the downsizer a full-size 256-beat
// burst is 512 NI beats, split into two parts whose responses merge into one.
class tb_adapter_test_long_bursts extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn           = 250;
    cfg.incr_weight     = 90;
    cfg.wrap_weight     = 10;
    cfg.fixed_weight    = 0;
    cfg.lock_pct        = 0;
    cfg.narrow_pct      = 25;
    cfg.long_pct        = 100;
    cfg.max256_pct      = 60;
    cfg.max_outstanding = 8;
  endfunction

  virtual function void check();
    require(env.n_len256 > 0, "256-beat bursts");
    if (cfg.agent_bytes > cfg.ni_bytes) require(env.nchk.n_split > 0, "split 256-beat bursts");
  endfunction
endclass
