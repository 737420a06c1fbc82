// rsp_timeout: the initiator NI's response timeout and the late-response path (error-protection
// specification, response timeout). One page of a target is slow: its subordinate answers a
// read there only after SLOW_LAT cycles. For every initiator and two timeout settings
// (prescaler, bound): a directed read to the slow page completes at the initiator with SLVERR
// on every beat, between BOUND x (PRESCALE + 1) and (BOUND + 1) x (PRESCALE + 1) cycles after
// its address handshake (plus the port's crossing); while its late response is still on its
// way, reads of the same ID to ordinary pages follow, more than the reorder buffer has slots,
// so the timed-out slot is reserved again, once or twice (the slot generation tells a late
// response up to 2**GEN_W - 1 reuses old): each completes OKAY with the model's data (the late
// response is never matched to a later transaction); the follow reads use the initiator's own
// pages other than the slow page, under a bound above their own worst response time (the queue
// of reads at the target and the subordinate's stalls). The slow read's port takes its response
// without READY stalls (the specification's window does not include the agent's). Once the late
// response has arrived it is dropped and counted: counters TIMEOUT and LATE one each, the log
// holds the TIMEOUT (first) at the initiator node, port L; IRQ_STATUS TIMEOUT and LATE set and
// clear by W1C. Then the same slow read with the timeout off (RAS_CTRL.TO_EN = 0) and with
// BOUND = 0 completes OKAY.
class bsn_test_rsp_timeout extends bsn_test_ras_base;
  localparam int unsigned SLOW_LAT = 3000;
  localparam int unsigned PORT_SLACK = 60;
  // Timeout of the follow reads: 960..1024 cycles, above their worst response time.
  localparam int unsigned FOLLOW_PRESCALE = 63;
  localparam int unsigned FOLLOW_BOUND = 15;
  tb_addr_t slow_page[int];  // per target

  function new(bsn_top_env env);
    super.new("rsp_timeout", env, 1);
  endfunction

  virtual task body();
    int unsigned pres[2] = '{15, 63};
    int unsigned bnd [2] = '{9, 3};
    for (int unsigned t = 0; t < cfg.num_tgt; t++) begin
      tb_addr_t pg = env.model.any_page(t);
      slow_page[t]                          = pg;
      env.tgt[t].knobs.slow_page[pg[39:12]] = SLOW_LAT;
    end
    for (int unsigned i = 0; i < cfg.num_ini; i++)
      for (int unsigned k = 0; k < 2; k++)
        if (ini_selected(i)) late_case(i, $urandom_range(cfg.num_tgt - 1), pres[k], bnd[k]);
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      if (!ini_selected(i)) continue;
      off_case(i, $urandom_range(cfg.num_tgt - 1), 1'b0, 10);
      off_case(i, $urandom_range(cfg.num_tgt - 1), 1'b1, 0);
    end
  endtask

  // An address in one of ini's own pages of tgt other than the slow page (every page of a
  // target is some initiator's own page; the follow reads must not wait on the slow one).
  function tb_addr_t fast_addr(int unsigned ini, int unsigned tgt);
    tb_addr_t pg = env.model.own_page(ini, tgt);
    for (int unsigned k = 0; k < 64 && pg[39:12] == slow_page[tgt][39:12]; k++)
    pg = env.model.own_page(ini, tgt);
    if (pg[39:12] == slow_page[tgt][39:12])
      bsn_tb_log::error(name, $sformatf(
                        "initiator %0d has no own page of target %0d but the slow one", ini, tgt));
    return pg + tb_addr_t'($urandom_range(31) * 64);
  endfunction

  // A single-beat read of the slow page of tgt from ini with AXI ID 1.
  task slow_read(int unsigned ini, int unsigned tgt, output bsn_top_traffic_seq s,
                 output bsn_axi_txn t, output bit ok);
    int unsigned bb = cfg.ini_bus_bytes(ini);
    s = env.traffic(ini, 0);
    s.tgts = '{int'(tgt)};
    t = s.directed(
        AXI_RD,
        slow_page[tgt] + tb_addr_t'($urandom_range(
            63
        ) * 64),
        8'd0,
        3'(bsn_axi_txn::clog2_bytes(
            bb
        )),
        1'b0,
        8'd1
    );
    s.place(t, ok, 1'b1);
    if (!ok) bsn_tb_log::error(name, $sformatf("could not admit %s", t.sprint()));
  endtask

  task late_case(int unsigned ini, int unsigned tgt, int unsigned prescale, int unsigned bound);
    bsn_top_traffic_seq s;
    bsn_axi_txn t;
    bit ok;
    longint cyc;
    int unsigned exp[NUM_KINDS] = '{default: 0};
    int unsigned lo = bound * (prescale + 1);
    int unsigned hi = (bound + 1) * (prescale + 1) + PORT_SLACK;
    int unsigned n_follow = cfg.rob_entries + 4;
    bsn_axi_txn follow[$];
    string what = $sformatf(
        "late response, initiator %0d, target %0d, prescale %0d, bound %0d",
        ini,
        tgt,
        prescale,
        bound
    );
    ras_clear();
    set_timeout(1'b1, prescale, bound);
    slow_read(ini, tgt, s, t, ok);
    if (!ok) return;
    expect_local_slverr(t);
    port_ready_on(ini);
    s.send_one(t);
    s.wait_done(t, 400000);
    port_ready_restore(ini);
    cyc = (t.t_done - t.t_addr) / 1600;
    if (t.t_done == 0) return;
    if (cyc < lo || cyc > hi)
      bsn_tb_log::error(
          name, $sformatf(
          "%s: SLVERR %0d cycles after the address handshake, expected %0d..%0d", what, cyc, lo, hi
          ));
    else bsn_tb_log::info(name, $sformatf("%s: SLVERR after %0d cycles", what, cyc));
    // Same-ID reads to ordinary pages while the late response is on its way, all sent at once:
    // one of them reserves the timed-out slot again before the late response arrives. The
    // specification asks for a bound above the fabric's worst response time; the case's bound
    // is not (ROB_ENTRIES + 4 reads queue at one target whose subordinate may stall AR or R for
    // up to 250 cycles), so the follow reads run with a bound of 15 ticks of 64 cycles. The
    // timed-out slot stays expired (its expiry is not undone by a new setting).
    set_timeout(1'b1, FOLLOW_PRESCALE, FOLLOW_BOUND);
    for (int unsigned k = 0; k < n_follow; k++) begin
      bsn_axi_txn         f;
      bsn_top_traffic_seq fs;
      make_at(ini, tgt, AXI_RD, 8'($urandom_range(1)), fast_addr(ini, tgt), fs, f, ok);
      if (!ok) break;
      fs.send_one(f);
      follow.push_back(f);
    end
    foreach (follow[k]) s.wait_done(follow[k], 400000);
    // The late response arrives and is dropped; the subordinate has answered once it is idle.
    env.wait_idle(400000, 200);
    check_log(what, KIND_TIMEOUT, cfg.ini_nodes[ini], 0);
    exp[KIND_TIMEOUT] = 1;
    exp[KIND_LATE]    = 1;
    check_counts(what, exp);
    check_irq(what,
              (32'(1) << bsn_regs_pkg::IRQ_STATUS_TIMEOUT_LSB) |
              (32'(1) << bsn_regs_pkg::IRQ_STATUS_LATE_LSB));
  endtask

  // The slow read with the timeout off (en = 0, or bound = 0) completes OKAY; nothing logged.
  task off_case(int unsigned ini, int unsigned tgt, bit en, int unsigned bound);
    bsn_top_traffic_seq s;
    bsn_axi_txn t;
    bit ok;
    bit [31:0] d;
    string what = $sformatf("timeout off (TO_EN %0d, BOUND %0d), initiator %0d", en, bound, ini);
    ras_clear();
    set_timeout(en, 0, bound);
    slow_read(ini, tgt, s, t, ok);
    if (!ok) return;
    s.send_one(t);
    s.wait_done(t, 400000);
    env.wait_idle(400000, 50);
    rd(bsn_regs_pkg::REG_RAS_LOG, d);
    if (d[bsn_regs_pkg::RAS_LOG_VALID_LSB])
      bsn_tb_log::error(name, $sformatf("%s: RAS_LOG %08h holds an error", what, d));
  endtask
endclass
