// bsn_test_ras_base: base of the error-protection tests (error-protection specification: data
// parity and poison, header protection, response timeout, error log, counters, interrupt and
// injection registers at 0x500-0x5ff).
// Function: register helpers over APB with the offsets and fields of the register package:
// clear the log and counters, read the log and the seven per-kind counters, check the first
// error and the counts against what a test expects, check an interrupt status bit with its
// enable, the irq output and its W1C clear, arm an injection and wait for its DONE, program the
// response timeout; single directed transactions with the model's expectation changed for a
// transaction that an error completes locally. The log, counters and status reach APB through
// a handshake snapshot a few cycles after the event, so every check polls before it judges.
virtual class bsn_test_ras_base extends bsn_top_test;
  // Kinds of RAS_LOG.KIND and the counter of each kind.
  localparam int unsigned KIND_DATA_W = 0;
  localparam int unsigned KIND_DATA_R = 1;
  localparam int unsigned KIND_HDR_RTR = 2;
  localparam int unsigned KIND_HDR_TGT = 3;
  localparam int unsigned KIND_HDR_INI = 4;
  localparam int unsigned KIND_TIMEOUT = 5;
  localparam int unsigned KIND_LATE = 6;
  localparam int unsigned NUM_KINDS = 7;
  // RAS_INJ.KIND
  localparam int unsigned INJ_DPAR = 0;
  localparam int unsigned INJ_HPAR = 1;
  localparam int unsigned INJ_TPAR = 2;
  // Polls of a register before a check gives up (each poll is one APB read, 4 apb_clk cycles).
  localparam int unsigned POLLS = 200;

  // Directed cases run on every ini_step-th initiator (+ras_ini_step=<n>, default 1: all) of
  // the range ini_lo .. ini_hi (+ras_ini_lo=<i>, +ras_ini_hi=<i>, default all), so that a long
  // configuration can run its initiators in separate test lines; together the lines cover every
  // case of the one line. A range without a selected initiator fails the test.
  int unsigned ini_step;
  int unsigned ini_lo;
  int unsigned ini_hi;

  function new(string name, bsn_top_env env, int unsigned default_txns);
    bit any = 1'b0;
    super.new(name, env, default_txns);
    if (!$value$plusargs("ras_ini_step=%d", ini_step) || ini_step == 0) ini_step = 1;
    if (!$value$plusargs("ras_ini_lo=%d", ini_lo)) ini_lo = 0;
    if (!$value$plusargs("ras_ini_hi=%d", ini_hi) || ini_hi >= cfg.num_ini)
      ini_hi = cfg.num_ini - 1;
    for (int unsigned i = 0; i < cfg.num_ini; i++) any |= ini_selected(i);
    if (!any)
      bsn_tb_log::error(name, $sformatf(
                        "no initiator selected in %0d..%0d (step %0d)", ini_lo, ini_hi, ini_step));
  endfunction

  function bit ini_selected(int unsigned i);
    return (i >= ini_lo) && (i <= ini_hi) && ((i % ini_step) == 0);
  endfunction

  function bit [11:0] cnt_reg(int unsigned kind);
    case (kind)
      KIND_DATA_W: return bsn_regs_pkg::REG_RAS_CNT_DATA_W;
      KIND_DATA_R: return bsn_regs_pkg::REG_RAS_CNT_DATA_R;
      KIND_HDR_RTR: return bsn_regs_pkg::REG_RAS_CNT_HDR_RTR;
      KIND_HDR_TGT: return bsn_regs_pkg::REG_RAS_CNT_HDR_TGT;
      KIND_HDR_INI: return bsn_regs_pkg::REG_RAS_CNT_HDR_INI;
      KIND_TIMEOUT: return bsn_regs_pkg::REG_RAS_CNT_TIMEOUT;
      default: return bsn_regs_pkg::REG_RAS_CNT_LATE;
    endcase
  endfunction

  function string kind_name(int unsigned kind);
    case (kind)
      KIND_DATA_W: return "DATA_W";
      KIND_DATA_R: return "DATA_R";
      KIND_HDR_RTR: return "HDR_RTR";
      KIND_HDR_TGT: return "HDR_TGT";
      KIND_HDR_INI: return "HDR_INI";
      KIND_TIMEOUT: return "TIMEOUT";
      KIND_LATE: return "LATE";
      default: return "?";
    endcase
  endfunction

  task rd(bit [11:0] a, output bit [31:0] d);
    bit e;
    env.apb.read(a, d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on the read of %03h", a));
  endtask

  task wr(bit [11:0] a, bit [31:0] d);
    bit e;
    env.apb.write(a, d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on the write of %03h", a));
  endtask

  // Clear the log and every counter, and the error-protection interrupt status bits.
  task ras_clear();
    wr(bsn_regs_pkg::REG_RAS_LOG, 32'(1) << bsn_regs_pkg::RAS_LOG_VALID_LSB);
    wr(bsn_regs_pkg::REG_IRQ_STATUS, ras_irq_mask());
    noc_cycles(40);
  endtask

  function bit [31:0] ras_irq_mask();
    return (32'(1) << bsn_regs_pkg::IRQ_STATUS_DPAR_LSB) |
        (32'(1) << bsn_regs_pkg::IRQ_STATUS_HPAR_LSB) |
        (32'(1) << bsn_regs_pkg::IRQ_STATUS_TIMEOUT_LSB) |
        (32'(1) << bsn_regs_pkg::IRQ_STATUS_LATE_LSB);
  endfunction

  // Poll RAS_LOG until VALID, at most POLLS reads.
  task wait_log(output bit [31:0] d);
    int unsigned k = 0;
    do begin
      rd(bsn_regs_pkg::REG_RAS_LOG, d);
      k++;
    end while (!d[bsn_regs_pkg::RAS_LOG_VALID_LSB] && k < POLLS);
  endtask

  // The log must hold an error of kind at node and port (its VC is reported, not checked: the
  // test cannot know the VC that the NI's stream pinning chose).
  task check_log(string what, int unsigned kind, int unsigned node, int unsigned port);
    bit          [31:0] d;
    int unsigned        k;
    int unsigned        n;
    int unsigned        p;
    int unsigned        v;
    wait_log(d);
    k = d[bsn_regs_pkg::RAS_LOG_KIND_LSB+:bsn_regs_pkg::RAS_LOG_KIND_W];
    n = d[bsn_regs_pkg::RAS_LOG_NODE_LSB+:bsn_regs_pkg::RAS_LOG_NODE_W];
    p = d[bsn_regs_pkg::RAS_LOG_PORT_LSB+:bsn_regs_pkg::RAS_LOG_PORT_W];
    v = d[bsn_regs_pkg::RAS_LOG_VC_LSB+:bsn_regs_pkg::RAS_LOG_VC_W];
    if (!d[bsn_regs_pkg::RAS_LOG_VALID_LSB] || k != kind || n != node || p != port)
      bsn_tb_log::error(name, $sformatf(
                        "%s: %08h (valid %0d kind %0d node %0d port %0d vc %0d), not %s %0d %0d",
                        what,
                        d,
                        d[bsn_regs_pkg::RAS_LOG_VALID_LSB],
                        k,
                        n,
                        p,
                        v,
                        kind_name(
                            kind
                        ),
                        node,
                        port
                        ));
    else
      bsn_tb_log::info(name, $sformatf(
                       "%s: RAS_LOG kind %s node %0d port %0d vc %0d", what, kind_name(k), n, p, v
                       ));
  endtask

  // Every counter must reach its expected count (polled) and then read exactly that.
  task check_counts(string what, int unsigned exp[NUM_KINDS]);
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      bit          [31:0] d;
      int unsigned        polls = 0;
      do begin
        rd(cnt_reg(k), d);
        polls++;
      end while (d[15:0] != exp[k] && polls < 20);
      if (d != 32'(exp[k]))
        bsn_tb_log::error(name, $sformatf(
                          "%s: RAS counter %s = %0d (register %08h), expected %0d",
                          what,
                          kind_name(
                              k
                          ),
                          d[15:0],
                          d,
                          exp[k]
                          ));
    end
  endtask

  // Error-protection status bits must be exactly set_mask (polled); then, for each set bit with
  // its enable, irq is high, and after the bit's W1C clear low again.
  task check_irq(string what, bit [31:0] set_mask);
    bit          [31:0] d;
    int unsigned        polls = 0;
    do begin
      rd(bsn_regs_pkg::REG_IRQ_STATUS, d);
      polls++;
    end while ((d & ras_irq_mask()) != set_mask && polls < 40);
    if ((d & ras_irq_mask()) != set_mask)
      bsn_tb_log::error(
          name, $sformatf(
          "%s: IRQ_STATUS %08h, expected error-protection bits %08h", what, d, set_mask));
    for (int unsigned b = 0; b < 32; b++) begin
      if (!set_mask[b]) continue;
      wr(bsn_regs_pkg::REG_IRQ_ENABLE, 32'(1) << b);
      noc_cycles(40);
      if (env.ctl_vif.irq !== 1'b1)
        bsn_tb_log::error(name, $sformatf("%s: irq low with IRQ_STATUS bit %0d enabled", what, b));
      wr(bsn_regs_pkg::REG_IRQ_STATUS, 32'(1) << b);
      noc_cycles(40);
      if (env.ctl_vif.irq !== 1'b0)
        bsn_tb_log::error(name, $sformatf(
                          "%s: irq still high after the W1C clear of IRQ_STATUS bit %0d", what, b));
      rd(bsn_regs_pkg::REG_IRQ_STATUS, d);
      if (d[b])
        bsn_tb_log::error(name, $sformatf("%s: IRQ_STATUS bit %0d set after its clear", what, b));
      wr(bsn_regs_pkg::REG_IRQ_ENABLE, 32'h0);
    end
  endtask

  // Settings reach noc_clk through one handshake bundle (registers document); a write while a
  // bundle is in flight waits for it, so a setting can take two bundle handshakes, each about
  // 4 x 2 + 3 edges of the slower clock (apb_clk, 10 ns here): SETTLE noc_clk cycles cover both,
  // so that an ARM has reached its NI before the test sends the flit it must flip.
  localparam int unsigned SETTLE = 200;

  // Arm one injection at the NI of node; DONE must read 0 after the arm.
  task inj_arm(int unsigned node, int unsigned kind, int unsigned gran);
    bit [31:0] d;
    wr(bsn_regs_pkg::REG_RAS_INJ,
       (32'(node) << bsn_regs_pkg::RAS_INJ_NODE_LSB) |
       (32'(kind) << bsn_regs_pkg::RAS_INJ_KIND_LSB) |
       (32'(gran) << bsn_regs_pkg::RAS_INJ_GRAN_LSB) | (32'(1) << bsn_regs_pkg::RAS_INJ_ARM_LSB));
    noc_cycles(SETTLE);
    rd(bsn_regs_pkg::REG_RAS_INJ, d);
    if (d[bsn_regs_pkg::RAS_INJ_DONE_LSB])
      bsn_tb_log::error(name, $sformatf("RAS_INJ %08h: DONE set right after ARM", d));
  endtask

  // DONE must be set once the injected flit has gone.
  task inj_check_done(string what);
    bit          [31:0] d;
    int unsigned        polls = 0;
    do begin
      rd(bsn_regs_pkg::REG_RAS_INJ, d);
      polls++;
    end while (!d[bsn_regs_pkg::RAS_INJ_DONE_LSB] && polls < 40);
    if (!d[bsn_regs_pkg::RAS_INJ_DONE_LSB])
      bsn_tb_log::error(name, $sformatf("%s: RAS_INJ %08h: DONE not set", what, d));
  endtask

  // Response timeout: enable and program prescaler and bound (RAS_CTRL keeps both checks on).
  task set_timeout(bit en, int unsigned prescale, int unsigned bound);
    wr(bsn_regs_pkg::REG_RAS_TO,
       (32'(prescale) << bsn_regs_pkg::RAS_TO_PRESCALE_LSB) |
       (32'(bound) << bsn_regs_pkg::RAS_TO_BOUND_LSB));
    wr(bsn_regs_pkg::REG_RAS_CTRL,
       (32'(1) << bsn_regs_pkg::RAS_CTRL_DPAR_EN_LSB) |
       (32'(1) << bsn_regs_pkg::RAS_CTRL_HPAR_EN_LSB) |
       (32'(en) << bsn_regs_pkg::RAS_CTRL_TO_EN_LSB));
    noc_cycles(SETTLE);
  endtask

  // One directed INCR transaction from initiator ini to target tgt at offset ofs of one of its
  // own pages (every lane strobed, no poison), admitted by the model; the caller may change its
  // expectation before send().
  task make_one(int unsigned ini, int unsigned tgt, axi_dir_e dir, bit [7:0] len,
                output bsn_top_traffic_seq s, output bsn_axi_txn t, output bit ok);
    make_at(ini, tgt, dir, len, env.model.own_page(ini, tgt) + tb_addr_t'($urandom_range(31) * 64),
            s, t, ok);
  endtask

  // As make_one, at address a (in one of the initiator's own pages).
  task make_at(int unsigned ini, int unsigned tgt, axi_dir_e dir, bit [7:0] len, tb_addr_t a,
               output bsn_top_traffic_seq s, output bsn_axi_txn t, output bit ok);
    int unsigned bb = cfg.ini_bus_bytes(ini);
    s      = env.traffic(ini, 0);
    s.tgts = '{int'(tgt)};
    t      = s.directed(dir, a, len, 3'(bsn_axi_txn::clog2_bytes(bb)), 1'b0, 8'd1);
    s.place(t, ok, 1'b1);
    if (!ok) bsn_tb_log::error(name, $sformatf("could not admit %s", t.sprint()));
  endtask

  // Timed cases: the initiator's port takes every R beat and B at once (no READY stalls) and
  // sends its W beats without the long VALID stalls of its timing, so that the measured
  // completion is the NI's and not the agent's (a write's local B follows its last W beat); a
  // stall or gap already under way ends at once (one drawn in the idle cycles before would hold
  // READY low for up to stall_max agent cycles); restore gives back the settings.
  int unsigned saved_ready_pct;
  int unsigned saved_ready_stall_pml;
  int unsigned saved_valid_stall_pml;

  function void port_ready_on(int unsigned ini);
    saved_ready_pct                  = env.ini[ini].tim.ready_pct;
    saved_ready_stall_pml            = env.ini[ini].tim.ready_stall_pml;
    saved_valid_stall_pml            = env.ini[ini].tim.valid_stall_pml;
    env.ini[ini].tim.ready_pct       = 100;
    env.ini[ini].tim.ready_stall_pml = 0;
    env.ini[ini].tim.valid_stall_pml = 0;
    env.ini[ini].drv.end_stalls();
  endfunction

  function void port_ready_restore(int unsigned ini);
    env.ini[ini].tim.ready_pct       = saved_ready_pct;
    env.ini[ini].tim.ready_stall_pml = saved_ready_stall_pml;
    env.ini[ini].tim.valid_stall_pml = saved_valid_stall_pml;
  endfunction

  // The read or write t completes at its initiator with SLVERR and reaches no subordinate: for
  // a write no byte is written (the model's image keeps the old bytes).
  function void expect_local_slverr(bsn_axi_txn t);
    t.exp_resp = RESP_SLVERR_C;
    if (t.dir == AXI_WR) begin
      t.updates_mem = 1'b0;
      t.tgt_skip    = 1'b1;
    end
  endfunction

  // Send t and wait for it to complete; returns the noc_clk cycles from its address handshake
  // to its completion at the initiator port.
  task send_wait(bsn_top_traffic_seq s, bsn_axi_txn t, output longint cycles);
    s.send_one(t);
    s.wait_done(t, 400000);
    cycles = (t.t_done - t.t_addr) / 1600;
  endtask

  // Router hops from node a to node b on XY (routers passed, both ends included).
  function int unsigned xy_routers(int unsigned a, int unsigned b);
    int dx = int'(cfg.node_x(a)) - int'(cfg.node_x(b));
    int dy = int'(cfg.node_y(a)) - int'(cfg.node_y(b));
    return 1 + ((dx < 0) ? -dx : dx) + ((dy < 0) ? -dy : dy);
  endfunction
endclass
