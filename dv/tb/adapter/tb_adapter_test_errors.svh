// Test errors: traffic into the SLVERR, DECERR, half-DECERR and hashed regions of the
// subordinate's response map, mixed with OKAY regions, then 256-beat full-size writes and reads
// at the start of half-DECERR pages: on the downsizer the first part answers DECERR while the W
// beats of the second part are still arriving (the NI drains them); one agent B with the merged
// DECERR must follow the last W beat. Every BRESP and RRESP is checked against the merge of the
// predicted NI responses.
class tb_adapter_test_errors extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn = 800;
    cfg.regions.delete();
    cfg.regions  = '{0, 1, 8, 9, 10, 11};
    cfg.long_pct = 15;
  endfunction

  virtual task body();
    env.run_traffic(cfg.n_txn);
    env.wait_idle();
    // DECERR on the first part of a split write while its later W beats arrive.
    cfg.regions.delete();
    cfg.regions        = '{10, 9};
    cfg.incr_weight    = 100;
    cfg.wrap_weight    = 0;
    cfg.fixed_weight   = 0;
    cfg.lock_pct       = 0;
    cfg.full_size_only = 1;
    cfg.max256_pct     = 100;
    cfg.write_pct      = 70;
    cfg.sub_wready_pct = 60;
    cfg.sub_min_delay  = 0;
    cfg.sub_max_delay  = 2;
    env.run_traffic(60);
    env.wait_idle();
  endtask

  virtual function void check();
    require(env.achk.n_err_resp > 0, "error responses");
    if (cfg.agent_bytes > cfg.ni_bytes)
      require(env.sub.n_err_b_w_pending > 0, "error B while W beats of its ID were arriving");
  endfunction
endclass
