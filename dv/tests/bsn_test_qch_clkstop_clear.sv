// qch_clkstop_clear: a log clear written while noc_clk is stopped in QUIESCED (integration guide,
// fabric quiesce: there the SoC may stop noc_clk, and qactive is the condition on which its clock
// controller exits; registers document: a write of 1 to ERR_STATUS.VALID or RAS_LOG.VALID is held
// until its clear has been applied in noc_clk, and an error whose address handshake follows the
// write's completion always shows; AMBA APB: a transfer ends only with PREADY; AMBA Low Power
// Interface specification, Q-Channel: QACTIVE is the device's request to be made operational).
// Rounds ERR_STATUS, then RAS_LOG (+qclr_reg=ERR_STATUS or +qclr_reg=RAS_LOG runs one). First the
// log holds an entry: a single-beat read to an unmapped address at initiator 0, answered DECERR
// and logged; or a data parity error injected (RAS_INJ) on the W beat of a single-beat write of
// initiator 0 to target 0, logged as DATA_W at the target's node. The request is accepted on the
// idle fabric, qactive is low 20 noc_clk cycles later, the harness stops noc_clk, and 20 apb_clk
// cycles later 0x1 (PSTRB 0xF) is written to the register. Within DECIDE_MAX apb_clk cycles of
// its access phase the write completes (noc_clk still stopped) or qactive rises. If it rose, the
// test acts as the clock controller: CTL_DELAY cycles later it restarts noc_clk and exits (QREQn
// high, QACCEPTn high); the write completes within DONE_MAX cycles of the restart, and qactive
// is high at every apb_clk edge from its rise until then. In RUN the log then reads clear (RAS:
// every counter 0 too), qactive falls, and a new error of the same kind, handshaken after the
// write completed, shows with the fields of its transaction (the model checks responses, data and
// poison). Either outcome passes; neither within the bound fails with the register, the cycles
// waited, PREADY and qactive.
class bsn_test_qch_clkstop_clear extends bsn_test_ras_base;
  // apb_clk cycles of the access phase in which the write must complete or raise qactive. With
  // noc_clk running the registers document gives a clear 7 wait states at the rated clocks, up to
  // 11 with another settings bundle in flight; a block that completes the write without noc_clk,
  // or raises qactive from its apb_clk side, needs no longer, so 16 covers that with margin and
  // stays far below the APB driver's own time-out of 1,000 cycles.
  localparam int unsigned DECIDE_MAX = 16;
  // apb_clk cycles from qactive seen high to the restart of noc_clk: the clock controller's
  // synchronizer and decision; qactive is sampled at each of them.
  localparam int unsigned CTL_DELAY = 4;
  // apb_clk cycles from the restart of noc_clk to the write's completion: the clear's crossing to
  // noc_clk and its handshake back (at most 11 wait states, above), the first noc_clk edges and
  // the Q-Channel exit beside them; about three times the documented worst case.
  localparam int unsigned DONE_MAX = 32;
  localparam int unsigned STOP_WAIT = 20;  // apb_clk cycles from the clock stop to the write
  localparam int unsigned RESTART_NOC = 20;  // noc_clk cycles from the restart to QREQn high
  localparam int unsigned DRAIN = 50;  // noc_clk cycles from the exit to the check of qactive
  // noc_clk cycles between the two reads of the cleared log: a snapshot of the old entry that
  // crossed late would show in the second.
  localparam int unsigned LATE_SNAP = 100;
  localparam int unsigned ERR_POLLS = 60;  // reads of ERR_STATUS before a logged error is missing
  int unsigned qch_timeout = 200000;  // Q-Channel answer time-out, controller clock cycles
  longint period;  // noc_clk period in ps
  longint unsigned noc_edges;
  bit wr_done;
  int unsigned n_rounds;
  int unsigned n_want;
  int unsigned n_completed;
  int unsigned n_raised;

  function new(bsn_top_env env);
    super.new("qch_clkstop_clear", env, 1);
  endfunction

  // The injected parity error is checked by the model as WPOISON at the target.
  virtual function void configure();
    env.use_poison(0);
  endfunction

  task apb_cycles(int unsigned n);
    repeat (n) @(posedge env.apb.drv.cif.clk);
  endtask

  // ---- Decode-error log ----
  task read_err(output bit [31:0] st, output bit [39:0] a, output bit [15:0] id);
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] d;
    rd(bsn_regs_pkg::REG_ERR_STATUS, st);
    rd(bsn_regs_pkg::REG_ERR_ADDR_LO, lo);
    rd(bsn_regs_pkg::REG_ERR_ADDR_HI, hi);
    rd(bsn_regs_pkg::REG_ERR_ID, d);
    a  = {hi[7:0], lo};
    id = d[15:0];
  endtask

  // One single-beat read of initiator 0 to an unmapped address: answered DECERR (the model
  // expects it), then in the log with its address, ID, direction, initiator and count 1.
  task err_entry(string what, bit [7:0] id, output bsn_axi_txn t);
    bsn_top_traffic_seq        s = env.traffic(0, 0);
    bit                 [ 2:0] size = 3'(bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(0)));
    bit                        ok;
    bit                 [31:0] st;
    bit                 [39:0] a;
    bit                 [15:0] lid;
    int unsigned               polls = 0;
    localparam int unsigned VALID_B = bsn_regs_pkg::ERR_STATUS_VALID_LSB;
    t = s.directed(AXI_RD, env.model.unmapped_page() + tb_addr_t'(64 * id), 8'd0, size, 1'b0, id);
    s.place(t, ok, 1'b1);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf("%s: could not admit %s", what, t.sprint()));
      return;
    end
    if (t.exp_resp != RESP_DECERR_C)
      bsn_tb_log::error(
          name, $sformatf(
          "%s: the model expects %0d, not DECERR, for %s", what, t.exp_resp, t.sprint()));
    s.send_one(t);
    s.wait_done(t, 20000);
    if (t.t_done == 0) return;
    if (t.rresp.size() != 1 || t.rresp[0] != RESP_DECERR_C)
      bsn_tb_log::error(name, $sformatf("%s: %s not answered DECERR", what, t.sprint()));
    env.wait_idle(100000, 20);
    do begin
      rd(bsn_regs_pkg::REG_ERR_STATUS, st);
      polls++;
    end while (!st[VALID_B] && polls < ERR_POLLS);
    read_err(st, a, lid);
    if (!st[VALID_B] || st[bsn_regs_pkg::ERR_STATUS_IS_WRITE_LSB] != 1'b0 ||
        st[bsn_regs_pkg::ERR_STATUS_KIND_LSB+:bsn_regs_pkg::ERR_STATUS_KIND_W] !=
        bsn_pkg::ERR_KIND_DECERR ||
        st[bsn_regs_pkg::ERR_STATUS_INI_LSB+:bsn_regs_pkg::ERR_STATUS_INI_W] != 0 ||
        st[bsn_regs_pkg::ERR_STATUS_COUNT_LSB+:bsn_regs_pkg::ERR_STATUS_COUNT_W] != 1 ||
        a != 40'(t.addr) || lid != 16'(t.id))
      bsn_tb_log::error(
          name, $sformatf(
          "%s: ERR_STATUS %08h address %010h ID %0h: not %s, count 1", what, st, a, lid, t.sprint()
          ));
  endtask

  // ---- Error-protection log ----
  // One single-beat write of initiator 0 to target 0 with a data parity error injected on its W
  // beat at the initiator's NI: the target port shows WPOISON (model), the log holds DATA_W at
  // the target's node, port L, and the DATA_W counter is one, every other zero.
  task ras_entry(string what, output bsn_axi_txn t);
    bsn_top_traffic_seq s;
    bit                 ok;
    longint             cyc;
    int unsigned        exp [NUM_KINDS] = '{default: 0};
    inj_arm(cfg.ini_nodes[0], INJ_DPAR, 0);
    make_one(0, 0, AXI_WR, 8'd0, s, t, ok);
    if (!ok) return;
    t.inj_gran = 0;
    send_wait(s, t, cyc);
    env.wait_idle(400000, 20);
    inj_check_done(what);
    check_log(what, KIND_DATA_W, cfg.tgt_nodes[0], 0);
    exp[KIND_DATA_W] = 1;
    check_counts(what, exp);
  endtask

  // ---- The clear with noc_clk stopped ----
  // The access phase completes at this apb_clk edge (PSEL, PENABLE and PREADY high).
  function automatic bit access_done(bsn_apb_vif_t v);
    return v.psel === 1'b1 && v.penable === 1'b1 && v.pready === 1'b1;
  endfunction

  // No noc_clk edge since e0, while the harness holds the clock stopped.
  function void check_stopped(string rn, longint unsigned e0);
    if (noc_edges != e0)
      bsn_tb_log::error(
          name, $sformatf(
          "%s clear: %0d noc_clk edges while the harness held it stopped", rn, noc_edges - e0));
  endfunction

  // The clock controller restarts noc_clk and then exits (QREQn high, QACCEPTn high).
  task restart_exit();
    env.ctl_vif.noc_clk_stop = 1'b0;
    noc_cycles(RESTART_NOC);
    env.qch.drv.exit(qch_timeout);
  endtask

  // Up to max apb_clk edges, until the write completes (t_cmp: the time of its edge; n: the
  // edges watched). With watch_q, qactive must be high at every edge before the completion; its
  // first fall is reported, naming the point the edges are counted from.
  task watch_done(string rn, bsn_apb_vif_t v, int unsigned max, bit watch_q, string after,
                  inout bit completed, inout bit fell, inout longint t_cmp, output int unsigned n);
    n = 0;
    while (!completed && n < max) begin
      @(posedge env.apb.drv.cif.clk);
      n++;
      if (access_done(v)) begin
        completed = 1'b1;
        t_cmp     = $time;
      end else if (watch_q && env.ctl_vif.qactive !== 1'b1 && !fell) begin
        fell = 1'b1;
        bsn_tb_log::error(name, $sformatf(
                          "%s clear: QACTIVE fell %0d apb_clk cycles after %s, %s",
                          rn,
                          n,
                          after,
                          "the write not complete"
                          ));
      end
    end
  endtask

  // Writes d to register ra with noc_clk stopped (e0: noc_clk edges counted at the stop) and
  // judges the outcome; returns with noc_clk running, the fabric in RUN and the write completed
  // (t_cmp: the time of its completing edge, 0 if it never completed).
  task clear_stopped(string rn, bit [11:0] ra, bit [31:0] d, longint unsigned e0,
                     output longint t_cmp);
    bsn_apb_vif_t v = env.apb.drv.vif;
    bsn_apb_txn   x = new();
    int unsigned  idle_save = env.apb.drv.idle_max;
    int unsigned  setup = 0;
    int unsigned  acc = 0;
    int unsigned  m = 0;
    bit           completed = 1'b0;
    bit           raised = 1'b0;
    bit           fell = 1'b0;
    bit           pre = 1'b0;
    int unsigned  k_done = 0;
    string        how;
    x.write              = 1'b1;
    x.addr               = ra;
    x.wdata              = d;
    x.strb               = 4'hf;
    x.prot               = 3'b000;
    t_cmp                = 0;
    wr_done              = 1'b0;
    env.apb.drv.idle_max = 0;
    @(posedge env.apb.drv.cif.clk);
    fork
      begin
        env.apb.xfer(x);
        wr_done = 1'b1;
      end
    join_none
    // Every apb_clk edge of the access phase (PSEL and PENABLE high), as the subordinate samples
    // it: PREADY high completes the write; qactive, asynchronous, is taken at the same edges, as
    // a clock controller's synchronizer would take it.
    while (1'b1) begin
      @(posedge env.apb.drv.cif.clk);
      if (v.psel !== 1'b1 || v.penable !== 1'b1) begin
        if (++setup > 2) begin
          bsn_tb_log::error(name, $sformatf("%s clear: no access phase", rn));
          break;
        end
        continue;
      end
      acc++;
      if (access_done(v)) begin
        completed = 1'b1;
        t_cmp     = $time;
        break;
      end
      if (env.ctl_vif.qactive === 1'b1) begin
        raised = 1'b1;
        break;
      end
      if (acc >= DECIDE_MAX) break;
    end
    env.apb.drv.idle_max = idle_save;
    if (completed) begin
      n_completed++;
      how = $sformatf("completed with noc_clk stopped, %0d apb_clk cycles into the access phase",
                      acc);
      check_stopped(rn, e0);
      restart_exit();
    end else if (raised) begin
      n_raised++;
      // The controller's delay, with noc_clk still stopped: qactive must stay high.
      watch_done(rn, v, CTL_DELAY, 1'b1, "it rose, noc_clk stopped", completed, fell, t_cmp,
                 k_done);
      check_stopped(rn, e0);
      if (completed) pre = 1'b1;
      // The controller restarts noc_clk and then exits; meanwhile every apb_clk edge until the
      // write completes must see qactive high.
      fork
        restart_exit();
        watch_done(rn, v, DONE_MAX, 1'b1, "the noc_clk restart", completed, fell, t_cmp, m);
      join
      how = $sformatf("QACTIVE high %0d apb_clk cycles into the access phase", acc);
      if (!completed)
        bsn_tb_log::error(name, $sformatf(
                          "%s clear: not complete %0d apb_clk cycles after noc_clk restarted (%s)",
                          rn,
                          DONE_MAX,
                          how
                          ));
      else if (pre)
        how = $sformatf("%s, completed %0d cycles later, before the restart", how, k_done);
      else how = $sformatf("%s, completed %0d apb_clk cycles after the noc_clk restart", how, m);
    end else begin
      bsn_tb_log::error(name, $sformatf(
                        {
                          "%s clear with noc_clk stopped: neither completed nor QACTIVE high in ",
                          "%0d apb_clk cycles of the access phase (PREADY %b, QACTIVE %b)"
                        },
                        rn,
                        acc,
                        v.pready,
                        env.ctl_vif.qactive
                        ));
      // Let the write end (the clock controller restarts noc_clk as it would for any other
      // reason), so that the rest of the round still runs.
      env.ctl_vif.noc_clk_stop = 1'b0;
      watch_done(rn, v, DONE_MAX, 1'b0, "", completed, fell, t_cmp, m);
      how = completed ? $sformatf("completed %0d apb_clk cycles after the noc_clk restart", m) :
          $sformatf("not complete %0d apb_clk cycles after the noc_clk restart", m);
      noc_cycles(RESTART_NOC);
      env.qch.drv.exit(qch_timeout);
    end
    wait (wr_done);
    $display("MEASURE qch_clkstop_clear %s: %s, %0d wait states", rn, how, x.wait_states);
    if (x.slverr) bsn_tb_log::error(name, $sformatf("%s clear: PSLVERR", rn));
  endtask

  // One round: entry, quiesce, clock stop, clear, and the checks after it.
  task round(bit is_ras);
    string rn = is_ras ? "RAS_LOG" : "ERR_STATUS";
    bit [11:0] ra = is_ras ? bsn_regs_pkg::REG_RAS_LOG : bsn_regs_pkg::REG_ERR_STATUS;
    int unsigned vb = is_ras ? bsn_regs_pkg::RAS_LOG_VALID_LSB : bsn_regs_pkg::ERR_STATUS_VALID_LSB;
    bsn_axi_txn t;
    qch_result_e r;
    longint unsigned e0;
    longint t_cmp;
    bit [31:0] st;
    bit low_seen = 1'b0;
    env.wait_idle(100000, 20);
    // 1. The log holds an entry.
    if (is_ras) ras_entry({rn, ", the entry before the clear"}, t);
    else err_entry({rn, ", the entry before the clear"}, 8'd1, t);
    // 2. Quiesce: accepted, and nothing pending.
    env.qch.drv.request(qch_timeout, r);
    if (r != QCH_ACCEPTED) begin
      bsn_tb_log::error(name, $sformatf("%s round: request on an idle fabric %s", rn, r.name()));
      if (r == QCH_DENIED) env.qch.drv.exit(qch_timeout);
      return;
    end
    noc_cycles(20);
    if (env.ctl_vif.qactive !== 1'b0)
      bsn_tb_log::error(name, $sformatf("%s round: QACTIVE high when quiesced and idle", rn));
    // 3. The clock stops at its next falling edge, within one period.
    env.ctl_vif.noc_clk_stop = 1'b1;
    #(2 * period);
    e0 = noc_edges;
    for (int unsigned c = 0; c < STOP_WAIT; c++) begin
      apb_cycles(1);
      if (env.ctl_vif.qactive !== 1'b0 && !low_seen) begin
        low_seen = 1'b1;
        bsn_tb_log::error(name, $sformatf(
                          "%s round: QACTIVE high with noc_clk stopped and nothing pending", rn));
      end
    end
    // 4. and 5. The clear and its outcome.
    clear_stopped(rn, ra, 32'h1, e0, t_cmp);
    if (t_cmp == 0) return;
    // 6. In RUN: the log clear (read at once and again later), nothing pending, a later error
    // logged.
    for (int unsigned k = 0; k < 2; k++) begin
      rd(ra, st);
      if (st[vb])
        bsn_tb_log::error(name, $sformatf(
                          "%s round: %s %08h still valid %0s",
                          rn,
                          rn,
                          st,
                          (k == 0) ? "after the clear and the exit" : $sformatf(
                              "%0d noc_clk cycles later", DRAIN + LATE_SNAP
                          )
                          ));
      if (k != 0) break;
      noc_cycles(DRAIN);
      if (env.ctl_vif.qactive !== 1'b0)
        bsn_tb_log::error(name, $sformatf(
                          "%s round: QACTIVE high %0d noc_clk cycles after the exit", rn, DRAIN));
      noc_cycles(LATE_SNAP);
    end
    if (is_ras) begin
      int unsigned zero[NUM_KINDS] = '{default: 0};
      check_counts({rn, " round, after the clear"}, zero);
      ras_entry({rn, ", the error after the clear"}, t);
    end else err_entry({rn, ", the error after the clear"}, 8'd2, t);
    if (t != null && t.t_addr <= t_cmp)
      bsn_tb_log::error(name, $sformatf(
                        "%s round: the new error's handshake (%0d ps) is not after %s (%0d ps)",
                        rn,
                        t.t_addr,
                        "the clearing write's completion",
                        t_cmp
                        ));
    n_rounds++;
  endtask

  virtual task body();
    string sel;
    if (env.qch == null) begin
      bsn_tb_log::error(name, "the top under test has no Q-Channel: the test cannot run");
      return;
    end
    begin
      longint t0;
      @(posedge env.noc_cif.clk);
      t0 = $time;
      @(posedge env.noc_cif.clk);
      period = $time - t0;
    end
    fork
      forever begin
        @(posedge env.noc_cif.clk);
        noc_edges++;
      end
    join_none
    if (!$value$plusargs("qclr_reg=%s", sel)) sel = "";
    if (sel == "" || sel == "ERR_STATUS") begin
      n_want++;
      round(1'b0);
    end
    if (sel == "" || sel == "RAS_LOG") begin
      n_want++;
      round(1'b1);
    end
    if (n_want == 0)
      bsn_tb_log::error(name, $sformatf("+qclr_reg=%s: not ERR_STATUS or RAS_LOG", sel));
  endtask

  virtual function void check();
    $display("MEASURE qch_clkstop_clear %0d of %0d rounds: %0d completed stopped, %0d QACTIVE",
             n_rounds, n_want, n_completed, n_raised);
    if (n_rounds != n_want || n_want == 0)
      bsn_tb_log::error(name, $sformatf("%0d of %0d rounds ran to the end", n_rounds, n_want));
  endfunction
endclass
