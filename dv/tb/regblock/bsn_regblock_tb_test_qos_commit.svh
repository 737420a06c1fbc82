// Test qos_commit: the shadow registers of every regulator block. Random sets written to
// QOS_CTRL .. QOS_URG read back (shadow copy) and reach that block's regulator only at a COMMIT,
// intact (every field of qos_cfg_t from its register field) and held stable (the stand-in
// regulator checks cfg while commit_valid waits and between commits); PENDING reads 1 from the
// COMMIT write until the regulator's snapshot shows the set applied, then 0, and EPOCH counts
// the applications (wrapping after 16); shadow writes while a commit is pending change neither
// cfg nor the set in flight; COMMIT written again while one is pending is sent after it with the
// shadow set of that time (merged writes count one application); blocks are independent.
class bsn_regblock_tb_test_qos_commit extends bsn_regblock_tb_test;
  function new(bsn_regblock_tb_env env);
    super.new(env, "qos_commit");
  endfunction

  function string rn(string base, int unsigned i);
    return bsn_regblock_tb_reg_map::blk(base, i);
  endfunction

  function logic [31:0] fld(string base, int unsigned i, string f);
    return env.map.get(rn(base, i)).get(env.model.rw_val[rn(base, i)], f);
  endfunction

  // The set the shadow registers of block i give, field by field from the register table.
  function qos_cfg_t shadow_set(int unsigned i);
    qos_cfg_t c;
    c.rd.bucket_en = fld("QOS_CTRL", i, "RD_EN");
    c.wr.bucket_en = fld("QOS_CTRL", i, "WR_EN");
    c.rd.ovr_en    = fld("QOS_CTRL", i, "RD_OVR_EN");
    c.wr.ovr_en    = fld("QOS_CTRL", i, "WR_OVR_EN");
    c.rd.ovr_qos   = 4'(fld("QOS_CTRL", i, "RD_OVR_QOS"));
    c.wr.ovr_qos   = 4'(fld("QOS_CTRL", i, "WR_OVR_QOS"));
    c.urg_qos      = 4'(fld("QOS_CTRL", i, "URG_QOS"));
    c.rd.rate      = 16'(fld("QOS_RD_RATE", i, "RATE"));
    c.rd.depth     = 16'(fld("QOS_RD_DEPTH", i, "DEPTH"));
    c.wr.rate      = 16'(fld("QOS_WR_RATE", i, "RATE"));
    c.wr.depth     = 16'(fld("QOS_WR_DEPTH", i, "DEPTH"));
    c.rd.max_outst = 8'(fld("QOS_OUTST", i, "RD_MAX"));
    c.wr.max_outst = 8'(fld("QOS_OUTST", i, "WR_MAX"));
    c.urg_bound    = 16'(fld("QOS_URG", i, "BOUND"));
    return c;
  endfunction

  task write_shadow(int unsigned i);
    string names[7] = '{
        "QOS_CTRL",
        "QOS_RD_RATE",
        "QOS_RD_DEPTH",
        "QOS_WR_RATE",
        "QOS_WR_DEPTH",
        "QOS_OUTST",
        "QOS_URG"
    };
    foreach (names[k]) begin
      env.write_reg(rn(names[k], i), $urandom, 4'($urandom_range(15, 1)));
      env.check_reg(rn(names[k], i), "shadow read-back");
    end
  endtask

  task commit(int unsigned i);
    bsn_regblock_tb_reg r;
    r = env.map.get(rn("QOS_COMMIT", i));
    env.write_reg(r.name, r.field_mask("COMMIT") | ($urandom & ~r.field_mask("CLEAR")));
  endtask

  // Poll QOS_COMMIT until PENDING is 0; returns the reads that showed PENDING 1.
  task wait_applied(int unsigned i, output int unsigned n_pend, output logic [31:0] last);
    bsn_regblock_tb_reg r;
    int unsigned        n;
    r      = env.map.get(rn("QOS_COMMIT", i));
    n_pend = 0;
    n      = 0;
    do begin
      env.read_reg(r.name, last);
      if (r.get(last, "PENDING")) n_pend++;
      n++;
    end while (r.get(
        last, "PENDING"
    ) && n < 2000);
    if (r.get(last, "PENDING")) tb_error($sformatf("block %0d: PENDING stuck at 1", i));
  endtask

  task one_commit(int unsigned i, int unsigned apply_delay);
    int unsigned               n_pend;
    logic               [31:0] v;
    int unsigned               ep0;
    qos_cfg_t                  exp;
    bsn_regblock_tb_reg        r;
    r                    = env.map.get(rn("QOS_COMMIT", i));
    ep0                  = env.qos[i].applied;
    env.qos[i].apply_min = apply_delay;
    env.qos[i].apply_max = apply_delay;
    write_shadow(i);
    exp = shadow_set(i);
    commit(i);
    wait_applied(i, n_pend, v);
    if (apply_delay >= 20 && n_pend == 0)
      tb_error($sformatf("block %0d: PENDING never read 1 while the commit waited", i));
    if (r.get(v, "EPOCH") != 4'(ep0 + 1))
      tb_error(
          $sformatf(
          "block %0d: EPOCH %0d after a commit, expected %0d", i, r.get(v, "EPOCH"), 4'(ep0 + 1)));
    if (env.qos[i].last_cfg !== exp)
      tb_error(
          $sformatf(
          "block %0d: regulator got set %h, shadow registers give %h", i, env.qos[i].last_cfg, exp
          ));
  endtask

  virtual task body();
    int unsigned        n_pend;
    logic        [31:0] v;
    qos_cfg_t           exp;
    int unsigned        n_hist;
    // Every block, short and long application delays.
    for (int i = 0; i < cfg.num_ini; i++) begin
      one_commit(i, 0);
      one_commit(i, 60);
    end
    // Wrap EPOCH on one block.
    for (int k = 0; k < 17; k++) one_commit(cfg.num_ini - 1, $urandom_range(10, 0));
    // Shadow writes while a commit is pending; a second COMMIT merges and follows.
    for (int i = 0; i < cfg.num_ini; i++) begin
      int unsigned ep0;
      env.qos[i].apply_min = 400;
      env.qos[i].apply_max = 400;
      ep0                  = env.qos[i].applied;
      write_shadow(i);
      exp = shadow_set(i);
      commit(i);
      env.wait_apb(20);
      write_shadow(i);
      commit(i);
      write_shadow(i);
      commit(i);
      wait_applied(i, n_pend, v);
      n_hist = env.qos[i].cfg_hist.size();
      if (n_hist < 2 || env.qos[i].cfg_hist[n_hist-2] !== exp)
        tb_error($sformatf("block %0d: the first of two commits did not carry its set", i));
      if (env.qos[i].last_cfg !== shadow_set(i))
        tb_error($sformatf(
                 "block %0d: the merged commit carried %h, shadow registers give %h",
                 i,
                 env.qos[i].last_cfg,
                 shadow_set(
                     i
                 )
                 ));
      if (env.qos[i].applied != ep0 + 2)
        tb_error($sformatf(
                 "block %0d: %0d applications for a commit and two merged ones",
                 i,
                 env.qos[i].applied - ep0
                 ));
      env.qos[i].apply_min = 0;
      env.qos[i].apply_max = 8;
    end
    // All blocks at once.
    for (int i = 0; i < cfg.num_ini; i++) begin
      write_shadow(i);
      commit(i);
    end
    env.settle();
    env.align_apb();
    for (int i = 0; i < cfg.num_ini; i++) begin
      if (env.qos[i].last_cfg !== shadow_set(i))
        tb_error($sformatf(
                 "block %0d: set %h after the commit of every block, expected %h",
                 i,
                 env.qos[i].last_cfg,
                 shadow_set(
                     i
                 )
                 ));
    end
    env.check_all_regs("after the commit of every block");
  endtask
endclass
