// Test irq: IRQ_STATUS (W1C), IRQ_ENABLE and the irq level.
// - with IRQ_ENABLE 0 a logged error sets IRQ_STATUS and irq stays low;
// - irq follows IRQ_ENABLE from the cycle after the write (writes whose PSTRB leaves out the
//   enable's byte change nothing), and IRQ_STATUS W1C: writes of 0 or without the byte change
//   nothing, a 1 clears it and irq is low from the next cycle;
// - after a clear of the log a new error sets IRQ_STATUS again;
// - a W1C in the same apb_clk cycle as a new logged error: trials with the W1C placed around
//   the cycle where the status rises (calibrated first). IRQ_STATUS ends clear exactly when irq
//   was seen high at or before the W1C edge; a status rising in the W1C cycle must survive. The
//   number of trials that hit that cycle is reported and must not be zero;
// - random steps (enable writes, W1C writes with random data and strobes, new errors, reads)
//   with irq compared with IRQ_STATUS & IRQ_ENABLE after each.
// Not checked (not specified): IRQ_STATUS for an error that is counted while the log already
// holds one; it is printed.
class bsn_regblock_tb_test_irq extends bsn_regblock_tb_test;
  int unsigned n_race   = 60;
  int unsigned n_random = 80;

  function new(bsn_regblock_tb_env env);
    super.new(env, "irq");
  endfunction

  // irq in the cycle after the write that just completed.
  task expect_irq_next(bit exp, string ctx);
    @(posedge env.vif.apb_clk);
    if (env.vif.irq !== exp) begin
      tb_error($sformatf(
               "%s: irq %b in the cycle after the write, expected %b", ctx, env.vif.irq, exp));
    end
  endtask

  task new_error(output decerr_event_t e);
    longint ts;
    env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, ts);
    env.settle();
    env.align_apb();
  endtask

  task directed();
    decerr_event_t        e;
    logic          [31:0] d;
    logic          [31:0] en_mask;
    logic          [31:0] st_mask;
    en_mask = env.map.get("IRQ_ENABLE").field_mask("DECERR");
    st_mask = env.map.get("IRQ_STATUS").field_mask("DECERR");
    env.set_irq_enable(1'b0);
    new_error(e);
    env.check_reg("IRQ_STATUS", "error logged with the interrupt disabled");
    env.check_irq("error logged with the interrupt disabled");
    if (env.mon.irq_high_cycles != 0) tb_error("irq was high with IRQ_ENABLE 0");
    // enable
    env.write_reg("IRQ_ENABLE", en_mask);
    expect_irq_next(1'b1, "IRQ_ENABLE set");
    env.write_reg("IRQ_ENABLE", '0, ~4'h1);
    expect_irq_next(1'b1, "IRQ_ENABLE written 0 without its byte");
    env.write_reg("IRQ_ENABLE", '0);
    expect_irq_next(1'b0, "IRQ_ENABLE cleared");
    env.write_reg("IRQ_ENABLE", '1, ~4'h1);
    expect_irq_next(1'b0, "IRQ_ENABLE written 1 without its byte");
    env.write_reg("IRQ_ENABLE", '1);
    expect_irq_next(1'b1, "IRQ_ENABLE set with all ones");
    // W1C
    env.write_reg("IRQ_STATUS", ~st_mask);
    expect_irq_next(1'b1, "IRQ_STATUS written 0");
    env.write_reg("IRQ_STATUS", '1, ~4'h1);
    expect_irq_next(1'b1, "IRQ_STATUS written 1 without its byte");
    env.check_reg("IRQ_STATUS", "IRQ_STATUS written without effect");
    env.write_reg("IRQ_STATUS", st_mask);
    expect_irq_next(1'b0, "IRQ_STATUS cleared");
    env.align_apb();
    env.check_reg("IRQ_STATUS", "IRQ_STATUS cleared");
    // An error counted while the log holds one: not specified, printed only.
    new_error(e);
    env.read_reg("IRQ_STATUS", d);
    tb_info($sformatf("IRQ_STATUS after an error counted with the log held: %h (not checked)", d));
    env.clear_irq();
    env.model.irq_status = 1'b0;
    // Clear the log; a new error sets the status again.
    env.quiet_clear();
    env.check_irq("log and status cleared");
    new_error(e);
    env.check_reg("IRQ_STATUS", "new error after a clear");
    env.check_irq("new error after a clear");
    check_log(1'b1, e, 1, "new error after a clear");
    env.clear_irq();
    expect_irq_next(1'b0, "IRQ_STATUS cleared after the new error");
    env.align_apb();
  endtask

  task race();
    decerr_event_t      e;
    longint             ts;
    longint             lat;
    bsn_regblock_tb_reg rs;
    int unsigned        n_before;
    int unsigned        n_same;
    int unsigned        n_after;
    longint             tp;
    longint             bound;
    rs       = env.map.get("IRQ_STATUS");
    tp       = cfg.apb_period();
    n_before = 0;
    n_same   = 0;
    n_after  = 0;
    // Calibration: event sampled to the first edge that sees irq high.
    env.quiet_clear();
    env.set_irq_enable(1'b1);
    env.mon.arm_irq();
    env.err.send_one(0, e, ts);
    bound = cfg.bound_ps(cfg.err_lat_apb, cfg.err_lat_noc);
    while (env.mon.irq_first_high == NEVER && $time - ts < bound) @(posedge env.vif.apb_clk);
    if (env.mon.irq_first_high == NEVER) begin
      tb_error("race calibration: irq not raised by a logged error");
      return;
    end
    lat = env.mon.irq_first_high - ts;
    tb_info($sformatf("irq rises %0d ps after the event edge", lat));
    for (int n = 0; n < n_race; n++) begin
      bsn_regblock_tb_apb_txn        t;
      longint                        h;
      logic                   [31:0] fin;
      int                            idle;
      int                            off;
      env.quiet_clear();
      off  = int'(n % 9) - 4;
      // From this edge: W1C edge after idle + 2 periods, status edge after about two noc_clk
      // periods (event driven and sampled) plus lat less one period.
      idle = int'((2 * cfg.noc_period() + lat - tp) / tp) - 2 + off;
      if (idle < 0) idle = 0;
      t      = new(1'b1, 12'(rs.offset), rs.field_mask("DECERR") | 32'($urandom), 4'hf);
      t.prot = 3'($urandom);
      t.idle = idle;
      env.mon.arm_irq();
      fork
        begin
          if (n % 2 == 1) env.err.idle_cycles($urandom_range(2, 0));
          env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, ts);
        end
        env.drv.access(t);
      join
      env.settle();
      env.align_apb();
      h = env.mon.irq_first_high;
      env.read_reg("IRQ_STATUS", fin);
      if (h != NEVER && h <= t.done_time) begin
        n_before++;
        if (rs.get(fin, "DECERR") != 0) begin
          tb_error(
              $sformatf(
              "race %0d: irq high at %0d, W1C at %0d did not clear IRQ_STATUS", n, h, t.done_time));
        end
      end else begin
        if (h == t.done_time + tp) n_same++;
        else n_after++;
        if (rs.get(fin, "DECERR") == 0) begin
          string when;
          when = pick(h == t.done_time + tp, "in the cycle of", "after");
          tb_error($sformatf(
                   "race %0d: status raised %s the W1C at %0d (irq high at %0d) lost",
                   n,
                   when,
                   t.done_time,
                   h
                   ));
        end
      end
      // Take the observed outcome (checked above) as the model's.
      env.model.irq_status = (rs.get(fin, "DECERR") != 0);
      check_log(1'b1, e, 1, $sformatf("race %0d", n));
    end
    $display("MEASURE irq_race_same_cycle=%0d trials (before %0d, after %0d, of %0d)", n_same,
             n_before, n_after, n_race);
    if (n_same == 0) tb_error("no trial placed the W1C in the cycle where IRQ_STATUS rises");
  endtask

  task random_steps();
    for (int n = 0; n < n_random; n++) begin
      decerr_event_t e;
      int unsigned   k;
      k = $urandom_range(4, 0);
      case (k)
        0: env.write_reg("IRQ_ENABLE", $urandom, 4'($urandom));
        1: env.write_reg("IRQ_STATUS", $urandom, 4'($urandom));
        2: begin
          env.quiet_clear();
          new_error(e);
        end
        3: env.check_reg("IRQ_STATUS", "random step");
        default: env.check_reg("IRQ_ENABLE", "random step");
      endcase
      env.settle();
      env.align_apb();
      env.check_irq($sformatf("random step %0d", n));
    end
  endtask

  virtual task body();
    directed();
    race();
    random_steps();
  endtask
endclass
