// Test backpressure: heavy random stalls everywhere: agent VALID on 30 % of cycles, BREADY and
// RREADY on 20 %, subordinate READY on 20-30 %, response delays up to 80 noc cycles, R beats of
// different IDs interleaved on most beats, few IDs so that per-ID order is stressed.
class tb_adapter_test_backpressure extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn            = 700;
    cfg.n_ids            = 3;
    cfg.agent_valid_pct  = 30;
    cfg.agent_bready_pct = 20;
    cfg.agent_rready_pct = 20;
    cfg.sub_awready_pct  = 25;
    cfg.sub_wready_pct   = 30;
    cfg.sub_arready_pct  = 20;
    cfg.sub_rvalid_pct   = 30;
    cfg.sub_bvalid_pct   = 30;
    cfg.sub_max_delay    = 80;
    cfg.interleave_pct   = 70;
    cfg.max_outstanding  = 16;
  endfunction
endclass
