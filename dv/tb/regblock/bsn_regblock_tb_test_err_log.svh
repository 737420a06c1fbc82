// Test err_log: the decode-error log against the model.
// - single events from random initiators: the first since the clear is held (address, ID,
//   direction, initiator), later events are counted; ERR_STATUS.VALID read back within the
//   latency bound (measured), IRQ_STATUS.DECERR set;
// - simultaneous events (directed sets and random subsets): the lowest initiator index is
//   logged and every event counted;
// - random streams while ERR_STATUS, ERR_ADDR_LO and ERR_ID are polled: every snapshot read is
//   one the log has held (VALID never drops without a clear, fields equal the first event,
//   COUNT never decreasing and never above the events driven);
// - saturation: COUNT reaches 65534 exactly, then 65535 from several events in one cycle, stays
//   there over 2,000 more cycles of events from every initiator (polled for a wrap), the first
//   event stays held, and a clear then a new event count from 1 again;
// - a new error right after a clear (swept over the noc_clk cycles after the clearing write
//   completes, from the first edge after it): it is always logged, COUNT 1, IRQ_STATUS set
//   again; the old error never shows after the clear;
// - stale snapshots: one, two or three back-to-back clears right after a burst of events (0 to
//   7 apb_clk cycles after it) read as an empty log in every read afterwards, and IRQ_STATUS
//   stays clear.
class bsn_regblock_tb_test_err_log extends bsn_regblock_tb_test;
  int unsigned n_single      = 32;
  int unsigned n_multi       = 24;
  int unsigned n_stream      = 6;
  int unsigned n_stale       = 48;
  int unsigned max_after     = 24;  // noc_clk cycles swept after a clear
  bit          do_saturation = 1'b1;

  function new(bsn_regblock_tb_env env, string name = "err_log");
    super.new(env, name);
  endfunction

  function bsn_regblock_tb_reg st_reg();
    return env.map.get("ERR_STATUS");
  endfunction

  // Log held by the model against the registers (after settle).
  task check_model_log(string ctx);
    check_log(env.model.log_valid, env.model.log_first, env.model.log_count, ctx);
    env.check_reg("IRQ_STATUS", ctx);
    env.check_irq(ctx);
  endtask

  task singles();
    longint max_lat;
    max_lat = 0;
    for (int n = 0; n < n_single; n++) begin
      decerr_event_t        e;
      longint               ts;
      longint               seen;
      logic          [31:0] st;
      int unsigned          ini;
      env.quiet_clear();
      ini = (n < cfg.num_ini) ? n : $urandom_range(cfg.num_ini - 1, 0);
      env.err.send_one(ini, e, ts);
      env.align_apb();
      env.poll_err_valid(ts, cfg.bound_ps(cfg.err_lat_apb, cfg.err_lat_noc), seen, st);
      if (seen == NEVER)
        tb_error($sformatf("single event %s: ERR_STATUS.VALID not seen", event_str(e)));
      else if (seen - ts > max_lat) max_lat = seen - ts;
      env.settle();
      env.align_apb();
      if (env.model.log_first != e) tb_error("model: first event not the one sent");
      check_log(1'b1, e, 1, $sformatf("single event %0d", n));
      check_model_log($sformatf("single event %0d", n));
      // More events, counted only.
      env.err.stream($urandom_range(20, 1), 60, 30);
      env.settle();
      env.align_apb();
      check_log(1'b1, e, env.model.log_count, $sformatf("single event %0d, then more", n));
      check_model_log($sformatf("single event %0d, then more", n));
    end
    measure("err_log_latency_ps", max_lat, cfg.bound_ps(cfg.err_lat_apb, cfg.err_lat_noc), "ps");
  endtask

  task multi();
    for (int n = 0; n < n_multi; n++) begin
      ini_vec_t vec;
      ev_info_t info;
      longint   ts;
      int       low;
      env.quiet_clear();
      case (n)
        0: vec = env.err.all_ini();
        1: vec = ini_vec_t'(1) | (ini_vec_t'(1) << (cfg.num_ini - 1));
        2: vec = ini_vec_t'(3) << (cfg.num_ini - 2);
        default: begin
          do vec = ini_vec_t'($urandom) & env.err.all_ini(); while ($countones(vec) < 2);
        end
      endcase
      env.err.rand_infos(info);
      env.err.send(vec, info, ts);
      low = -1;
      for (int i = cfg.num_ini - 1; i >= 0; i--) if (vec[i]) low = i;
      env.settle();
      env.align_apb();
      check_log(1'b1, info[low], $countones(vec), $sformatf("simultaneous %b", vec));
      check_model_log($sformatf("simultaneous %b", vec));
      // A later cycle with initiator 0 does not replace the held event.
      vec = env.err.rand_vec(50) | ini_vec_t'(1);
      begin
        ev_info_t info2;
        env.err.rand_infos(info2);
        env.err.send(vec, info2, ts);
      end
      env.settle();
      env.align_apb();
      check_log(1'b1, info[low], env.model.log_count, $sformatf("simultaneous, then %b", vec));
    end
  endtask

  // Poll the log registers while events arrive; every read must be a state the log has held.
  task poll_consistent(ref bit stop);
    bsn_regblock_tb_reg        rs;
    logic               [31:0] st;
    logic               [31:0] d;
    bit                        seen_valid;
    int unsigned               prev_count;
    int unsigned               count;
    decerr_event_t             first;
    string                     msg;
    rs         = st_reg();
    seen_valid = 1'b0;
    prev_count = 0;
    while (!stop) begin
      env.read_reg("ERR_STATUS", st);
      first = env.model.log_first;
      count = rs.get(st, "COUNT");
      if (rs.get(st, "VALID") == 1) begin
        if (!same_first(st, first)) begin
          msg = $sformatf("polled ERR_STATUS %s, first event %s", rs.fields_str(st),
                          event_str(first));
          tb_error(msg, "poll_first");
        end
        if (count < prev_count || count > env.model.log_count || count == 0) begin
          msg = $sformatf(
              "polled COUNT %0d: previous %0d, events so far %0d",
              count,
              prev_count,
              env.model.log_count
          );
          tb_error(msg, "poll_count");
        end
        prev_count = count;
        seen_valid = 1'b1;
      end else begin
        if (seen_valid) tb_error("polled ERR_STATUS.VALID dropped without a clear", "poll_drop");
        if (st != 0) tb_error($sformatf("polled ERR_STATUS %h with VALID 0", st), "poll_zero");
      end
      if (seen_valid) begin
        bit           lo;
        string        name;
        logic  [31:0] exp;
        lo   = chance(50);
        name = pick(lo, "ERR_ADDR_LO", "ERR_ID");
        exp  = lo ? 32'(first.addr[31:0]) : 32'(first.id);
        env.read_reg(name, d);
        if (d !== exp) begin
          msg = $sformatf("polled %s %h, first event %s", name, d, event_str(first));
          tb_error(msg, "poll_fields");
        end
      end
    end
  endtask

  // ERR_STATUS shows the initiator and direction of e.
  function bit same_first(logic [31:0] st, decerr_event_t e);
    bsn_regblock_tb_reg rs;
    rs = st_reg();
    return rs.get(st, "INI") == 32'(e.ini) && rs.get(st, "IS_WRITE") == 32'(e.is_write);
  endfunction

  task streams();
    for (int n = 0; n < n_stream; n++) begin
      bit stop;
      env.quiet_clear();
      stop = 1'b0;
      fork
        begin
          env.err.stream(400, 10 + 15 * n, 30);
          stop = 1'b1;
        end
        poll_consistent(stop);
      join
      env.settle();
      env.align_apb();
      check_model_log($sformatf("stream %0d", n));
    end
  endtask

  task saturation();
    ini_vec_t      vec;
    ev_info_t      info;
    longint        ts;
    decerr_event_t first;
    int            low;
    bit            stop;
    env.quiet_clear();
    vec = env.err.rand_vec(50);
    env.err.rand_infos(info);
    env.err.send(vec, info, ts);
    first = env.model.log_first;
    // Every initiator in every cycle up to 65534 exactly.
    stop  = 1'b0;
    fork
      begin
        while (env.model.log_count + cfg.num_ini <= COUNT_MAX - 1) begin
          env.err.rand_infos(info);
          env.err.send(env.err.all_ini(), info, ts);
        end
        vec = '0;
        for (int i = 0; i < cfg.num_ini; i++) begin
          if (env.model.log_count + $countones(vec) < COUNT_MAX - 1) vec[i] = 1'b1;
        end
        if (vec != 0) env.err.send(vec, info, ts);
        stop = 1'b1;
      end
      poll_consistent(stop);
    join
    env.settle();
    env.align_apb();
    if (env.model.log_count != COUNT_MAX - 1) tb_error("saturation: model count not 65534");
    check_log(1'b1, first, COUNT_MAX - 1, "count at 65534");
    // Several events in one cycle: saturate at 65535.
    vec = (cfg.num_ini >= 3) ? ini_vec_t'(7) : env.err.all_ini();
    env.err.send(vec, info, ts);
    if (cfg.num_ini == 1) env.err.send(vec, info, ts);
    env.settle();
    env.align_apb();
    check_log(1'b1, first, COUNT_MAX, "count saturated");
    // Many more, polled for a wrap.
    stop = 1'b0;
    fork
      begin
        repeat (2000) begin
          env.err.rand_infos(info);
          env.err.send(env.err.all_ini(), info, ts);
        end
        stop = 1'b1;
      end
      poll_consistent(stop);
    join
    env.settle();
    env.align_apb();
    check_log(1'b1, first, COUNT_MAX, "count saturated after 2000 more cycles");
    tb_info($sformatf("saturation: %0d events since the clear", env.err.n_events));
    check_model_log("saturated");
    // Clear, then one new event counts from 1.
    env.quiet_clear();
    check_log(1'b0, first, 0, "cleared after saturation");
    begin
      decerr_event_t e;
      env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, ts);
      env.settle();
      env.align_apb();
      check_log(1'b1, e, 1, "new event after the saturated log was cleared");
    end
  endtask

  // A new error d noc_clk cycles after the clear that removes an old one.
  task after_clear();
    longint             max_lost;
    longint             min_logged;
    int unsigned        n_lost;
    bsn_regblock_tb_reg rs;
    rs         = st_reg();
    max_lost   = -1;
    min_logged = NEVER;
    n_lost     = 0;
    for (int d = 0; d <= max_after; d++) begin
      decerr_event_t        a;
      decerr_event_t        b;
      ev_info_t             info;
      ini_vec_t             vec;
      longint               ts_a;
      longint               ts_b;
      longint               t_clr;
      bit                   clr_done;
      logic          [31:0] st;
      int unsigned          ini_b;
      env.quiet_clear();
      env.set_irq_enable(1'b1);
      env.err.send_one($urandom_range(cfg.num_ini - 1, 0), a, ts_a);
      env.settle();
      env.align_apb();
      env.clear_irq();
      env.settle();
      env.align_apb();
      // The new event differs from the old one in initiator and direction.
      ini_b = (a.ini + 1 + $urandom_range(cfg.num_ini - 2, 0)) % cfg.num_ini;
      env.err.rand_infos(info);
      info[ini_b].is_write = !a.is_write;
      b                    = info[ini_b];
      vec                  = '0;
      vec[ini_b]           = 1'b1;
      clr_done             = 1'b0;
      fork
        begin
          longint tw;
          env.write_addr(12'(rs.offset), rs.field_mask("VALID"), 4'hf, tw);
          t_clr    = tw;
          clr_done = 1'b1;
          for (int k = 0; k < 12; k++) begin
            env.read_reg("ERR_STATUS", st);
            if (rs.get(st, "VALID") == 1 && !same_first(st, b)) begin
              string msg;
              string got;
              string old;
              got = rs.fields_str(st);
              old = event_str(a);
              msg = $sformatf("after the clear ERR_STATUS reads %s (old error %s)", got, old);
              tb_error(msg, "stale_after_clear");
            end
          end
        end
        begin
          wait (clr_done);
          if (d > 0) env.err.idle_cycles(d);
          env.err.send(vec, info, ts_b);
        end
      join
      env.settle();
      env.align_apb();
      env.read_reg("ERR_STATUS", st);
      if (rs.get(st, "VALID") == 1) begin
        check_log(1'b1, b, 1, $sformatf("new error %0d noc_clk cycles after a clear", d));
        env.check_reg("IRQ_STATUS", $sformatf("new error %0d cycles after a clear", d));
        env.check_irq($sformatf("new error %0d cycles after a clear", d));
        if (ts_b - t_clr < min_logged) min_logged = ts_b - t_clr;
      end else begin
        // Reported after the clearing write completed, so it must have been logged.
        string what;
        string got;
        n_lost++;
        if (ts_b - t_clr > max_lost) max_lost = ts_b - t_clr;
        what = event_str(b);
        got  = rs.fields_str(st);
        tb_error($sformatf(
                 "error %s %0d ps after the clear completed not logged (ERR_STATUS %s)",
                 what,
                 ts_b - t_clr,
                 got
                 ), "lost_after_clear");
        // Continue from the observed state.
        env.model.clear_log();
        env.model.irq_status = 1'b0;
        env.check_reg("IRQ_STATUS", "error cleared with the old one");
      end
    end
    tb_info($sformatf(
            "new error after a clear: %0d of %0d cleared with the old error", n_lost, max_after + 1
            ));
    if (n_lost != 0) tb_info($sformatf("latest error lost after a clear: %0d ps", max_lost));
    if (min_logged != NEVER)
      tb_info($sformatf("earliest error logged after a clear: %0d ps", min_logged));
  endtask

  // n_clr clears, back to back without idle cycles, gap apb_clk cycles after a burst of events.
  task stale();
    bsn_regblock_tb_reg rs;
    rs = st_reg();
    for (int n = 0; n < n_stale; n++) begin
      logic        [31:0] st;
      int unsigned        gap;
      int unsigned        n_clr;
      string              ctx;
      gap   = n % 8;
      n_clr = 1 + (n / 8) % 3;
      ctx   = $sformatf("%0d clear(s) %0d apb_clk cycles after a burst", n_clr, gap);
      env.quiet_clear();
      env.err.stream(150, 60, 30);
      env.align_apb();
      env.wait_apb(gap);
      for (int c = 0; c < n_clr; c++) begin
        bsn_regblock_tb_apb_txn t;
        t      = new(1'b1, 12'(rs.offset), rs.field_mask("VALID"), 4'hf);
        t.prot = 3'($urandom);
        env.drv.access(t);
      end
      env.clear_irq();
      for (int k = 0; k < 24; k++) begin
        env.read_reg("ERR_STATUS", st);
        if (st != 0) begin
          tb_error($sformatf("%s: ERR_STATUS reads %s", ctx, rs.fields_str(st)), "stale_snapshot");
        end
      end
      env.settle();
      env.align_apb();
      check_log(1'b0, '0, 0, ctx);
      env.check_reg("IRQ_STATUS", ctx);
      env.check_irq(ctx);
    end
  endtask

  virtual task body();
    env.set_irq_enable(1'b1);
    singles();
    multi();
    streams();
    if (do_saturation) saturation();
    after_clear();
    stale();
  endtask
endclass
