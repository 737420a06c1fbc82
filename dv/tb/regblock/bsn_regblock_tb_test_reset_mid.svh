// Test reset_mid: both resets asserted in the middle of activity, at random times, eight times:
// random APB traffic (RW writes, TGT_LO_CAP writes, log and status clears, reads, unmapped
// transfers) and random decode-error streams run until the reset, which aborts the APB transfer
// in progress. After each reset: every register reads its reset value, irq is low, tgt_lo_cap
// returns to the reset value within its bound and ERR_STATUS reads empty in every poll (no
// snapshot from before the reset appears); then the unit works again: an error is logged
// exactly, the interrupt rises when enabled and a TGT_LO_CAP write reaches the output.
class bsn_regblock_tb_test_reset_mid extends bsn_regblock_tb_test;
  int unsigned n_iter      = 8;
  bit          bg_stop;
  int unsigned bg_running;

  function new(bsn_regblock_tb_env env);
    super.new(env, "reset_mid");
  endfunction

  task apb_traffic();
    bg_running++;
    while (!bg_stop) begin
      bsn_regblock_tb_apb_txn t;
      bsn_regblock_tb_reg     r;
      int unsigned            k;
      t = new();
      t.rand_all(cfg.max_idle, cfg.idle_zero_pct);
      k = $urandom_range(99, 0);
      if (k < 85) begin
        r      = env.map.regs[$urandom_range(env.map.regs.size()-1, 0)];
        t.addr = 12'(r.offset);
        if (k < 20) begin
          t.addr  = 12'(env.map.get("TGT_LO_CAP").offset);
          t.write = 1'b1;
          t.strb  = 4'hf;
        end
      end
      env.drv.access(t);
      if (t.aborted) break;
    end
    bg_running--;
  endtask

  task noc_traffic();
    bg_running++;
    while (!bg_stop) env.err.stream(1, 40, 30);
    bg_running--;
  endtask

  task after_reset(int unsigned it);
    logic          [31:0] st;
    decerr_event_t        e;
    longint               ts;
    longint               seen;
    string                ctx;
    ctx = $sformatf("after reset %0d", it);
    env.check_all_regs(ctx);
    env.check_irq(ctx);
    for (int k = 0; k < 16; k++) begin
      env.read_reg("ERR_STATUS", st);
      if (st != 0) tb_error($sformatf("%s: ERR_STATUS reads %h", ctx, st), "stale_reset");
    end
    while ($time < env.model.cap_valid_from) @(posedge env.vif.noc_clk);
    @(posedge env.vif.noc_clk);
    if (env.vif.tgt_lo_cap !== env.model.cap_value()) begin
      tb_error($sformatf(
               "%s: tgt_lo_cap %h, expected the reset value %h",
               ctx,
               env.vif.tgt_lo_cap,
               env.model.cap_value()
               ));
    end
    env.settle();
    env.align_apb();
    env.check_all_regs({ctx, ", settled"});
    // The unit works again.
    env.set_irq_enable(1'b1);
    env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, ts);
    env.align_apb();
    env.poll_err_valid(ts, cfg.bound_ps(cfg.err_lat_apb, cfg.err_lat_noc), seen, st);
    if (seen == NEVER) tb_error({ctx, ": new error not logged"});
    env.settle();
    env.align_apb();
    check_log(1'b1, e, 1, {ctx, ", new error"});
    env.check_reg("IRQ_STATUS", {ctx, ", new error"});
    env.check_irq({ctx, ", new error"});
    begin
      logic   [7:0] v;
      longint       tw;
      longint       bound;
      v = 8'($urandom) | 8'h1;
      env.write_addr(12'(env.map.get("TGT_LO_CAP").offset), 32'(v), 4'hf, tw);
      bound = cfg.bound_ps(cfg.cap_lat_apb, cfg.cap_lat_noc);
      while (env.vif.tgt_lo_cap !== v && $time - tw <= bound) @(posedge env.vif.noc_clk);
      if (env.vif.tgt_lo_cap !== v) begin
        tb_error($sformatf("%s: tgt_lo_cap %h, written %h", ctx, env.vif.tgt_lo_cap, v));
      end
      env.align_apb();
    end
  endtask

  virtual task body();
    for (int it = 0; it < n_iter; it++) begin
      longint run_ps;
      bg_stop    = 1'b0;
      bg_running = 0;
      fork
        apb_traffic();
        noc_traffic();
      join_none
      run_ps = longint'($urandom_range(400, 20)) * cfg.apb_period();
      #(run_ps);
      tb_info($sformatf("reset %0d after %0d ps of traffic", it, run_ps));
      bg_stop = 1'b1;
      env.reset();
      wait (bg_running == 0);
      after_reset(it);
    end
  endtask
endclass
