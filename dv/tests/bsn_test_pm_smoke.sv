// pm_smoke: bring-up of router clock gating and the fabric quiesce (the designer's directed test;
// the feature's tests are written separately from the specification). With PM_IDLE = 4 every
// router of an idle fabric must be asleep and count gated cycles; random traffic with gating on
// must pass the scoreboard and the model; a Q-Channel request on an idle fabric must be accepted
// (qdeny low), a request issued while quiesced must wait (qactive high) and complete after the
// exit; a request with traffic running and a short deny bound must end in accept or deny and
// release cleanly; PM_IDLE = 0 must wake every router.
class bsn_test_pm_smoke extends bsn_top_test;
  localparam int unsigned AsleepLsb = bsn_regs_pkg::PM_STATUS_ASLEEP_LSB;
  localparam int unsigned SnapLsb = bsn_regs_pkg::PM_CNT_SEL_SNAP_NODE_LSB;
  localparam int unsigned SnapW = bsn_regs_pkg::PM_CNT_SEL_SNAP_NODE_W;
  localparam int unsigned AccLsb = bsn_regs_pkg::QCH_STATUS_ACCEPTS_LSB;
  localparam int unsigned DenLsb = bsn_regs_pkg::QCH_STATUS_DENIES_LSB;
  function new(bsn_top_env env);
    super.new("pm_smoke", env, 40);
  endfunction

  task apb_wr(bit [11:0] a, bit [31:0] d);
    bit e;
    env.apb.write(a, d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a write to %03h", a));
  endtask

  task apb_rd(bit [11:0] a, output bit [31:0] d);
    bit e;
    env.apb.read(a, d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a read of %03h", a));
  endtask

  // Every router asleep (or none), polled with a bound.
  task expect_asleep(bit all, string what);
    bit          [31:0] st;
    int unsigned        n = cfg.mesh_x * cfg.mesh_y;
    bit          [15:0] want = all ? 16'((1 << n) - 1) : 16'h0;
    int unsigned        polls = 0;
    do begin
      noc_cycles(50);
      apb_rd(bsn_regs_pkg::REG_PM_STATUS, st);
      polls++;
    end while (st[AsleepLsb+:16] != want && polls < 40);
    if (st[AsleepLsb+:16] != want)
      bsn_tb_log::error(name, $sformatf(
                        "%s: PM_STATUS.ASLEEP %04h, expected %04h", what, st[AsleepLsb+:16], want));
  endtask

  // Gated-cycle count of router node, after its snapshot shows the selection.
  task gated_cycles(int unsigned node, output bit [31:0] count);
    bit          [31:0] sel;
    int unsigned        polls = 0;
    apb_wr(bsn_regs_pkg::REG_PM_CNT_SEL, 32'(node));
    do begin
      noc_cycles(20);
      apb_rd(bsn_regs_pkg::REG_PM_CNT_SEL, sel);
      polls++;
    end while (sel[SnapLsb+:SnapW] != SnapW'(node) && polls < 50);
    apb_rd(bsn_regs_pkg::REG_PM_CNT_VALUE, count);
  endtask

  task wait_q(string what, output bit accepted, output bit denied);
    int unsigned c = 0;
    accepted = 0;
    denied   = 0;
    while (c < 20000 && !accepted && !denied) begin
      noc_cycles(1);
      c++;
      accepted = (env.ctl_vif.qaccept_n === 1'b0);
      denied   = (env.ctl_vif.qdeny === 1'b1);
    end
    if (!accepted && !denied) bsn_tb_log::error(name, $sformatf("%s: no accept or deny", what));
    if (env.ctl_vif.qaccept_n === 1'b0 && env.ctl_vif.qdeny === 1'b1)
      bsn_tb_log::error(name, $sformatf("%s: qaccept_n low and qdeny high together", what));
  endtask

  task q_release(string what);
    int unsigned c = 0;
    env.ctl_vif.qreq_n = 1'b1;
    while (c < 200 && (env.ctl_vif.qaccept_n !== 1'b1 || env.ctl_vif.qdeny !== 1'b0)) begin
      noc_cycles(1);
      c++;
    end
    if (env.ctl_vif.qaccept_n !== 1'b1 || env.ctl_vif.qdeny !== 1'b0)
      bsn_tb_log::error(name, $sformatf("%s: Q-Channel outputs not back to Q_RUN", what));
  endtask

  virtual task body();
    bsn_top_traffic_seq        seqs                        [$];
    bit                 [31:0] cnt;
    bit                 [31:0] st;
    bit                        acc;
    bit                        den;
    int unsigned               n = cfg.mesh_x * cfg.mesh_y;

    // Gating on an idle fabric.
    apb_wr(bsn_regs_pkg::REG_PM_IDLE, 32'd4);
    expect_asleep(1, "idle fabric, PM_IDLE 4");
    for (int unsigned r = 0; r < n; r++) begin
      gated_cycles(r, cnt);
      if (cnt == 0) bsn_tb_log::error(name, $sformatf("router %0d: no gated cycle counted", r));
      else bsn_tb_log::info(name, $sformatf("router %0d: %0d gated cycles", r, cnt));
    end

    // Random traffic with the shortest idle time.
    apb_wr(bsn_regs_pkg::REG_PM_IDLE, 32'd1);
    all_traffic(txns, seqs);
    run_seqs(seqs);
    env.wait_idle();
    expect_asleep(1, "after traffic, PM_IDLE 1");

    // Quiesce on an idle fabric: accepted; a request while quiesced waits; exit.
    env.ctl_vif.qreq_n = 1'b0;
    wait_q("idle quiesce", acc, den);
    if (!acc || den) bsn_tb_log::error(name, "idle quiesce not accepted");
    apb_rd(bsn_regs_pkg::REG_QCH_STATUS, st);
    seqs.delete();
    seqs.push_back(env.traffic(0, 1));
    fork
      seqs[0].body();
    join_none
    noc_cycles(300);
    if (env.ctl_vif.qactive !== 1'b1)
      bsn_tb_log::error(name, "qactive low with a request held while quiesced");
    if (env.busy_count() == 0) bsn_tb_log::error(name, "no request waiting while quiesced");
    q_release("idle quiesce");
    env.wait_idle();

    // Quiesce under traffic with a deny bound of 64 cycles.
    apb_wr(bsn_regs_pkg::REG_QCH_CTRL, 32'(64) << bsn_regs_pkg::QCH_CTRL_DENY_BOUND_LSB);
    all_traffic(txns, seqs);
    running = 0;
    foreach (seqs[k]) begin
      automatic bsn_top_traffic_seq s = seqs[k];
      running++;
      fork
        begin
          s.body();
          running--;
        end
      join_none
    end
    noc_cycles(400);
    env.ctl_vif.qreq_n = 1'b0;
    wait_q("quiesce under traffic", acc, den);
    bsn_tb_log::info(name, $sformatf("quiesce under traffic: %s", acc ? "accepted" : "denied"));
    noc_cycles(100);
    q_release("quiesce under traffic");
    while (running != 0) noc_cycles(1);
    env.wait_idle();
    apb_rd(bsn_regs_pkg::REG_QCH_STATUS, st);
    bsn_tb_log::info(name, $sformatf("QCH_STATUS %08h", st));
    if (8'(st[AccLsb+:8] + st[DenLsb+:8]) != 8'd2)
      bsn_tb_log::error(name, $sformatf("QCH_STATUS %08h: not two accepts and denies", st));

    // Gating off wakes every router.
    apb_wr(bsn_regs_pkg::REG_PM_IDLE, 32'd0);
    expect_asleep(0, "PM_IDLE 0");
  endtask
endclass
