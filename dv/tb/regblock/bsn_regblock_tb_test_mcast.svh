// Test mcast: the multicast group registers, MCAST_STATUS.PENDING and the multicast error
// interrupt, from the register specification (multicast unit document, section Registers).
// - every group written with a random mask (random strobes): MCAST_GROUP reads the written bytes
//   with the bits of nodes without an invalidation port zero; PENDING is polled until it reads 0,
//   and at that read the noc_clk copy (mcast_mask output) must hold every group's value. The
//   number of writes whose first PENDING read showed 1 is reported and must not be zero;
// - bursts of writes to two or three groups back to back, then the same poll and check;
// - error events of the multicast kinds (12, 13, 14): IRQ_STATUS.MCAST_ERR set, also for an event
//   that is only counted (the log already holds an error) and for one that meets a log clear;
//   irq follows IRQ_ENABLE.MCAST_ERR; ERR_STATUS.KIND shows the logged kind; W1C clears it; a
//   decode error (kind 0) does not set it.
class bsn_regblock_tb_test_mcast extends bsn_regblock_tb_test;
  int unsigned n_single = 24;
  int unsigned n_burst = 10;
  int unsigned seen_pending = 0;

  function new(bsn_regblock_tb_env env);
    super.new(env, "mcast");
  endfunction

  function string grp(int unsigned g);
    return bsn_regblock_tb_reg_map::blk("MCAST_GROUP", g);
  endfunction

  // Poll MCAST_STATUS until PENDING reads 0, then compare the noc_clk copy with the model.
  task poll_and_check(string ctx);
    bsn_regblock_tb_reg        r;
    logic               [31:0] d;
    int unsigned               n;
    r = env.map.get("MCAST_STATUS");
    n = 0;
    forever begin
      env.read_reg("MCAST_STATUS", d);
      if (r.get(d, "PENDING") == 0) break;
      if (n == 0) seen_pending++;
      n++;
      if (n > 200) begin
        tb_error({ctx, ": MCAST_STATUS.PENDING stays 1"});
        return;
      end
    end
    for (int unsigned g = 0; g < MCAST_GROUPS; g++) begin
      logic [15:0] exp;
      exp = 16'(env.model.rw_val[grp(g)]);
      if (env.vif.mcast_mask[g] !== exp) begin
        tb_error($sformatf(
                 "%s: PENDING 0 but the noc_clk copy of group %0d is %h, expected %h",
                 ctx,
                 g,
                 env.vif.mcast_mask[g],
                 exp
                 ));
      end
    end
    env.model.mcast_quiet = 1'b1;
  endtask

  task groups();
    for (int unsigned k = 0; k < n_single; k++) begin
      int unsigned g;
      g = $urandom_range(MCAST_GROUPS - 1, 0);
      env.write_reg(grp(g), $urandom, (k < 8) ? 4'hf : 4'($urandom));
      env.check_reg(grp(g), $sformatf("%s after a write", grp(g)));
      poll_and_check($sformatf("single write %0d", k));
    end
    for (int unsigned k = 0; k < n_burst; k++) begin
      int unsigned n;
      n = $urandom_range(3, 2);
      for (int unsigned i = 0; i < n; i++) begin
        bsn_regblock_tb_apb_txn t;
        t = new(1'b1, 12'(env.map.get(grp($urandom_range(MCAST_GROUPS - 1, 0))).offset), $urandom,
                4'hf);
        t.rand_timing(0, 100);
        t.idle = 0;
        env.drv.access(t);
      end
      poll_and_check($sformatf("burst %0d", k));
    end
    tb_info($sformatf(
            "%0d of %0d group updates showed PENDING 1 at the first read",
            seen_pending,
            n_single + n_burst
            ));
    if (seen_pending == 0) tb_error("PENDING never read 1 after a group write");
  endtask

  task send_kind(logic [3:0] kind);
    ini_vec_t    vec;
    ev_info_t    info;
    longint      t;
    int unsigned i;
    bsn_regblock_tb_err_drv::rand_infos(info);
    i            = $urandom_range(cfg.num_ini - 1, 0);
    vec          = '0;
    vec[i]       = 1'b1;
    info[i].kind = kind;
    env.err.send(vec, info, t);
  endtask

  function logic [31:0] mcast_bit();
    return env.map.get("IRQ_STATUS").field_mask("MCAST_ERR");
  endfunction

  task errors();
    logic [3:0] kinds[3] = '{ERR_KIND_MCAST_RD, ERR_KIND_MCAST_FMT, ERR_KIND_MCAST_EMPTY};
    env.write_reg("IRQ_ENABLE", mcast_bit());
    foreach (kinds[k]) begin
      env.quiet_clear();
      env.write_reg("IRQ_STATUS", mcast_bit());
      send_kind(kinds[k]);
      env.settle();
      env.align_apb();
      env.check_all_regs($sformatf("after an error of kind %0d", kinds[k]));
      env.check_irq($sformatf("kind %0d", kinds[k]));
      // a second one, only counted: the log holds the first
      env.write_reg("IRQ_STATUS", mcast_bit());
      env.settle();
      env.align_apb();
      env.check_irq("MCAST_ERR cleared");
      send_kind(kinds[(k+1)%3]);
      env.settle();
      env.align_apb();
      env.check_all_regs("after a counted multicast error");
      env.check_irq("counted multicast error");
    end
    // A decode error does not set MCAST_ERR.
    env.quiet_clear();
    env.write_reg("IRQ_STATUS", mcast_bit());
    send_kind(ERR_KIND_DECERR);
    env.settle();
    env.align_apb();
    env.check_all_regs("after a decode error");
    // An event that meets a log clear still sets MCAST_ERR (whether the log keeps the event
    // depends on the order of the two at noc_clk: only MCAST_ERR is compared, then the log is
    // cleared again so that the model and the unit agree).
    for (int unsigned k = 0; k < 8; k++) begin
      logic [31:0] d;
      env.write_reg("IRQ_STATUS", mcast_bit());
      env.clear_log();
      send_kind(ERR_KIND_MCAST_FMT);
      env.settle();
      env.align_apb();
      env.read_reg("IRQ_STATUS", d);
      if ((d & mcast_bit()) == 0) begin
        tb_error($sformatf("multicast error at a log clear, trial %0d: MCAST_ERR not set", k));
      end
      env.quiet_clear();
    end
  endtask

  virtual task body();
    groups();
    errors();
    env.settle();
    env.align_apb();
    env.check_all_regs("end of test");
  endtask
endclass
