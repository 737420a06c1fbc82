// Test throughput: everything ready (agent VALID and READY always high, subordinate READY and
// VALID always high, zero response delay), full-size aligned modifiable INCR bursts of 64 beats,
// reads and writes together. Over a window of 2000 agent_clk cycles it prints the agent-side W
// and R beats per agent_clk cycle as MEASURE adapter_w_rate and adapter_r_rate and fails either
// below 0.95 of the rate the narrower side allows: 1.0 when the NI side carries at least the
// agent's bytes per second (equal width at an equal or lower agent clock, or an upsizer),
// NI_W * f_noc / (AGENT_W * f_agent) otherwise (the downsizer at one clock: 0.5).
class tb_adapter_test_throughput extends tb_adapter_test;
  localparam int unsigned Warmup = 300;
  localparam int unsigned Window = 2000;
  real w_rate;
  real r_rate;
  real bound;

  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.all_ready();
    cfg.n_txn           = 260;
    cfg.incr_weight     = 100;
    cfg.wrap_weight     = 0;
    cfg.fixed_weight    = 0;
    cfg.lock_pct        = 0;
    cfg.full_size_only  = 1;
    cfg.unaligned_pct   = 0;
    cfg.modifiable_pct  = 100;
    cfg.fixed_len       = 63;
    cfg.n_ids           = 4;
    cfg.max_outstanding = 16;
  endfunction

  virtual task body();
    real ratio;
    fork
      env.run_traffic(cfg.n_txn);
    join_none
    repeat (Warmup) @(posedge env.acvif.clk);
    env.measure(Window, w_rate, r_rate);
    $display("MEASURE adapter_w_rate=%0.3f", w_rate);
    $display("MEASURE adapter_r_rate=%0.3f", r_rate);
    wait (env.gen_running == 1'b0);
    env.wait_idle();
    ratio = (real'(cfg.ni_bytes) * real'(cfg.agent_period_ps)) /
        (real'(cfg.agent_bytes) * real'(cfg.noc_period_ps));
    bound = 0.95 * ((ratio < 1.0) ? ratio : 1.0);
  endtask

  virtual function void check();
    if (w_rate < bound)
      tb_adapter_log::error("test", $sformatf("W rate %0.3f below %0.3f", w_rate, bound));
    if (r_rate < bound)
      tb_adapter_log::error("test", $sformatf("R rate %0.3f below %0.3f", r_rate, bound));
  endfunction
endclass
