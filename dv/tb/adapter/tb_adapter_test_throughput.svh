// Test throughput: everything ready (agent VALID and READY always high, subordinate READY and
// VALID always high, zero response delay), reads and writes together, in two phases.
// Phase 1: full-size aligned modifiable INCR bursts of 64 beats. Over a window of 2000 agent_clk
// cycles it prints the agent-side W and R beats per agent_clk cycle as MEASURE adapter_w_rate and
// adapter_r_rate and fails either below 0.95 of the rate the narrower side allows: 1.0 when the
// NI side carries at least the agent's bytes per second (equal width at an equal or lower agent
// clock, or an upsizer), NI_W * f_noc / (AGENT_W * f_agent) otherwise (the downsizer at one
// clock: 0.5).
// Phase 2: single-beat reads and single-beat writes, each of the narrower port's width (so one NI
// beat each), 32 outstanding per direction. The specification requires one transfer per
// agent_clk cycle on every channel in steady state: after 300 agent_clk cycles for the crossing
// and the pipelines to fill, it counts over 2000 agent_clk cycles and prints MEASURE
// adapter_w1_rate and adapter_r1_rate; it fails either below 0.98 (40 cycles of the window for
// pointer-synchronization phase slips of an asynchronous crossing).
class tb_adapter_test_throughput extends tb_adapter_test;
  localparam int unsigned Warmup = 300;
  localparam int unsigned Window = 2000;
  localparam real SingleBound = 0.98;
  localparam int unsigned SingleTxns = 6000;
  localparam int unsigned SingleOutstanding = 32;
  real w_rate;
  real r_rate;
  real w1_rate;
  real r1_rate;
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

  // Start n bursts, skip the warm-up, count over the window, then let every burst complete.
  local task measure_phase(int unsigned n, output real w, output real r);
    fork
      env.run_traffic(n);
    join_none
    repeat (Warmup) @(posedge env.acvif.clk);
    env.measure(Window, w, r);
    wait (env.gen_running == 1'b0);
    env.wait_idle();
  endtask

  virtual task body();
    real         ratio;
    int unsigned narrow_bytes;
    measure_phase(cfg.n_txn, w_rate, r_rate);
    $display("MEASURE adapter_w_rate=%0.3f", w_rate);
    $display("MEASURE adapter_r_rate=%0.3f", r_rate);
    ratio = (real'(cfg.ni_bytes) * real'(cfg.agent_period_ps)) /
        (real'(cfg.agent_bytes) * real'(cfg.noc_period_ps));
    bound = 0.95 * ((ratio < 1.0) ? ratio : 1.0);
    narrow_bytes = (cfg.agent_bytes < cfg.ni_bytes) ? cfg.agent_bytes : cfg.ni_bytes;
    cfg.fixed_len = 0;
    cfg.max_size = tb_adapter_axi::log2(narrow_bytes);
    cfg.max_outstanding = SingleOutstanding;
    measure_phase(SingleTxns, w1_rate, r1_rate);
    $display("MEASURE adapter_w1_rate=%0.3f", w1_rate);
    $display("MEASURE adapter_r1_rate=%0.3f", r1_rate);
  endtask

  virtual function void check();
    if (w_rate < bound)
      tb_adapter_log::error("test", $sformatf("W rate %0.3f below %0.3f", w_rate, bound));
    if (r_rate < bound)
      tb_adapter_log::error("test", $sformatf("R rate %0.3f below %0.3f", r_rate, bound));
    if (w1_rate < SingleBound)
      tb_adapter_log::error("test", $sformatf(
                            "single-beat W rate %0.3f below %0.3f", w1_rate, SingleBound));
    if (r1_rate < SingleBound)
      tb_adapter_log::error("test", $sformatf(
                            "single-beat R rate %0.3f below %0.3f", r1_rate, SingleBound));
  endfunction
endclass
