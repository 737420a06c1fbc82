// bsn_test_pm_base: base of the router clock-gating and fabric quiesce tests.
// Function: the registers of the router clock-gating and quiesce functions over APB (idle time,
// per-router gated-cycle counters, quiesce deny bound and status; offsets and fields from the
// register package), the Q-Channel requests with their time-outs, and the bound of the gated
// cycles each router may have counted, from its link activity (bsn_tb_router_act).
// Handshakes: Q-Channel through the environment's agent; APB through the APB agent.
virtual class bsn_test_pm_base extends bsn_top_test;
  longint      period;  // noc_clk period in ps
  int unsigned idle_cycles;  // the programmed idle time (0: gating off)
  // Q-Channel answer time-out in controller clock cycles.
  int unsigned qch_timeout                                               = 200000;

  function new(string name, bsn_top_env env, int unsigned default_txns);
    super.new(name, env, default_txns);
  endfunction

  task measure_period();
    longint t0;
    @(posedge env.noc_cif.clk);
    t0 = $time;
    @(posedge env.noc_cif.clk);
    period = $time - t0;
  endtask

  // ---- Registers ----
  task set_idle(int unsigned n);
    bit e;
    env.apb.write(bsn_regs_pkg::REG_PM_IDLE, n << bsn_regs_pkg::PM_IDLE_CYCLES_LSB, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a write of PM_IDLE");
    idle_cycles = n;
  endtask

  task read_idle(output int unsigned n);
    bit [31:0] d;
    bit        e;
    env.apb.read(bsn_regs_pkg::REG_PM_IDLE, d, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a read of PM_IDLE");
    n = (d >> bsn_regs_pkg::PM_IDLE_CYCLES_LSB) & ((1 << bsn_regs_pkg::PM_IDLE_CYCLES_W) - 1);
  endtask

  // Gated-cycle counter of router r: select it, wait until the snapshot was taken with it, read.
  task read_gated(int unsigned r, output longint unsigned n);
    bit          [31:0] d;
    bit                 e;
    int unsigned        polls = 0;
    env.apb.write(bsn_regs_pkg::REG_PM_CNT_SEL, r << bsn_regs_pkg::PM_CNT_SEL_NODE_LSB, e);
    do begin
      env.apb.read(bsn_regs_pkg::REG_PM_CNT_SEL, d, e);
      polls++;
    end while (((d >> bsn_regs_pkg::PM_CNT_SEL_SNAP_NODE_LSB) &
                ((1 << bsn_regs_pkg::PM_CNT_SEL_SNAP_NODE_W) - 1)) != r && polls < 100);
    if (polls >= 100)
      bsn_tb_log::error(name, $sformatf("PM_CNT_SEL.SNAP_NODE never showed router %0d", r));
    env.apb.read(bsn_regs_pkg::REG_PM_CNT_VALUE, d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a read of router %0d's gated counter", r));
    n = d;
  endtask

  task read_gated_all(output longint unsigned n[]);
    n = new[cfg.num_nodes];
    foreach (n[r]) read_gated(r, n[r]);
  endtask

  task read_asleep(output bit [15:0] m);
    bit [31:0] d;
    bit        e;
    env.apb.read(bsn_regs_pkg::REG_PM_STATUS, d, e);
    m = d[bsn_regs_pkg::PM_STATUS_ASLEEP_LSB+:16];
  endtask

  // Deny bound in noc_clk cycles; 0: never deny.
  task set_q_bound(int unsigned n);
    bit e;
    env.apb.write(bsn_regs_pkg::REG_QCH_CTRL, n << bsn_regs_pkg::QCH_CTRL_DENY_BOUND_LSB, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a write of QCH_CTRL");
  endtask

  task read_q_status(output bit [31:0] st);
    bit e;
    env.apb.read(bsn_regs_pkg::REG_QCH_STATUS, st, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a read of QCH_STATUS");
  endtask

  function int unsigned q_state(bit [31:0] st);
    return (st >> bsn_regs_pkg::QCH_STATUS_STATE_LSB) & 3;
  endfunction

  // ---- Q-Channel ----
  function bit have_qch();
    if (env.qch == null) begin
      bsn_tb_log::error(name, "the top under test has no Q-Channel: the test cannot run");
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task q_request(output qch_result_e r);
    env.qch.drv.request(qch_timeout, r);
  endtask

  task q_exit();
    env.qch.drv.exit(qch_timeout);
  endtask

  // ---- Gated-cycle bounds ----
  // Gated cycles counted by every router between two counter reads at t0 and t1 (ps): at most
  // what its link activity allows (bsn_tb_router_act), plus slack cycles for the APB read
  // crossing; returns the number of routers that broke the bound.
  function int unsigned check_gated_bound(longint unsigned c0[], longint unsigned c1[], longint t0,
                                          longint t1, int unsigned slack, string what);
    int unsigned bad = 0;
    foreach (c0[r]) begin
      longint d = longint'(c1[r] - c0[r]);
      longint bound = bsn_tb_router_pkg::bsn_tb_router_act::get().gateable(
          r, t0, t1, idle_cycles, period
      );
      if (d > bound + longint'(slack)) begin
        bad++;
        bsn_tb_log::error(name, $sformatf(
                          "%s: router %0d counted %0d gated cycles, its link activity allows %0d",
                          what,
                          r,
                          d,
                          bound
                          ));
      end
    end
    return bad;
  endfunction
endclass
