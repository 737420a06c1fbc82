// Test qos_snap: regulator snapshots, QOS_STATUS and the regulator interrupt bits, per block.
// Counters set in a regulator's snapshot read back in QOS_RD_BYTES .. QOS_WR_STALL; CLEAR reads
// CLEAR_PENDING 1 until the regulator shows the clear applied and the counters zero at once,
// also while the regulator keeps sending snapshots taken before the clear (stale, dropped), and
// newer values after; a saturation flag new in a snapshot sets QOS_STATUS.SAT and
// IRQ_STATUS.QOS_SAT, a changed escalation count QOS_STATUS.URG and IRQ_STATUS.QOS_URG; irq is
// high exactly while an enabled status bit is set; writing 1 clears each bit and CLEAR clears
// SAT. The blocks of absent initiators (NUM_INI up to the array's 16) return PSLVERR on every
// offset, reads and writes.
class bsn_regblock_tb_test_qos_snap extends bsn_regblock_tb_test;
  function new(bsn_regblock_tb_env env);
    super.new(env, "qos_snap");
  endfunction

  function string rn(string base, int unsigned i);
    return bsn_regblock_tb_reg_map::blk(base, i);
  endfunction

  function qos_cnt_t rand_cnt();
    qos_cnt_t c;
    c.rd_bytes = $urandom;
    c.wr_bytes = $urandom;
    c.rd_stall = $urandom;
    c.wr_stall = $urandom;
    return c;
  endfunction

  task settle_check(string ctx);
    env.settle();
    env.align_apb();
    env.check_all_regs(ctx);
    env.check_irq(ctx);
  endtask

  task check_counters_now(int unsigned i, qos_cnt_t c, string ctx);
    logic [31:0] v;
    env.read_reg(rn("QOS_RD_BYTES", i), v);
    if (v !== c.rd_bytes)
      tb_error($sformatf("%s: QOS_RD_BYTES[%0d] %h, expected %h", ctx, i, v, c.rd_bytes));
    env.read_reg(rn("QOS_WR_BYTES", i), v);
    if (v !== c.wr_bytes)
      tb_error($sformatf("%s: QOS_WR_BYTES[%0d] %h, expected %h", ctx, i, v, c.wr_bytes));
    env.read_reg(rn("QOS_RD_STALL", i), v);
    if (v !== c.rd_stall)
      tb_error($sformatf("%s: QOS_RD_STALL[%0d] %h, expected %h", ctx, i, v, c.rd_stall));
    env.read_reg(rn("QOS_WR_STALL", i), v);
    if (v !== c.wr_stall)
      tb_error($sformatf("%s: QOS_WR_STALL[%0d] %h, expected %h", ctx, i, v, c.wr_stall));
  endtask

  task stale_clear(int unsigned i);
    bsn_regblock_tb_reg        r;
    logic               [31:0] v;
    qos_cnt_t                  c;
    int unsigned               n0;
    r = env.map.get(rn("QOS_COMMIT", i));
    c = rand_cnt();
    env.qos[i].set_snap(c, '0, env.qos[i].snap.urg_events);
    settle_check($sformatf("block %0d counters", i));
    // The regulator applies the clear only after 1000 cycles and keeps sending old counters.
    // The ten reads below take at most about 460 apb_clk cycles (five reads of up to 6 cycles
    // with their idle gaps and 15 cycles of wait each), so all of them fall before it.
    env.qos[i].clear_apply = 1000;
    n0                     = env.qos[i].n_clears;
    env.write_reg(r.name, r.field_mask("CLEAR"));
    for (int k = 0; k < 10; k++) begin
      env.read_reg(r.name, v);
      // CLEAR_PENDING is 1 until a snapshot shows the clear applied: it must read 1 while the
      // regulator has not applied it; once applied it may read either until the next snapshot.
      if (env.qos[i].clears_applied > n0) begin
        tb_info($sformatf("block %0d: read %0d of QOS_COMMIT after the clear was applied", i, k));
      end else if (r.get(v, "CLEAR_PENDING") != 1)
        tb_error($sformatf(
                 "block %0d: CLEAR_PENDING %0d before the clear was applied",
                 i,
                 r.get(
                     v, "CLEAR_PENDING"
                 )
                 ));
      check_counters_now(i, '0, $sformatf("block %0d, clear not yet applied", i));
      env.wait_apb(15);
    end
    env.settle();
    env.align_apb();
    env.read_reg(r.name, v);
    if (r.get(v, "CLEAR_PENDING") != 0)
      tb_error($sformatf("block %0d: CLEAR_PENDING still 1 after the clear was applied", i));
    check_counters_now(i, '0, $sformatf("block %0d, clear applied", i));
    c = rand_cnt();
    env.qos[i].set_snap(c, '0, env.qos[i].snap.urg_events);
    env.qos[i].clear_apply = 4;
    settle_check($sformatf("block %0d counters after the clear", i));
  endtask

  task events(int unsigned i);
    bsn_regblock_tb_reg ir;
    bsn_regblock_tb_reg qs;
    ir = env.map.get("IRQ_STATUS");
    qs = env.map.get(rn("QOS_STATUS", i));
    for (int en = 0; en < 8; en++) begin
      env.write_reg("IRQ_ENABLE", 32'(en));
      // A saturation flag, then an escalation.
      env.qos[i].set_snap(env.qos[i].snap.cnt, 4'(1 << $urandom_range(3, 0)),
                          env.qos[i].snap.urg_events);
      settle_check($sformatf("block %0d SAT, enable %b", i, 3'(en)));
      env.qos[i].set_snap(env.qos[i].snap.cnt, env.qos[i].snap.sat,
                          8'(env.qos[i].snap.urg_events + $urandom_range(3, 1)));
      settle_check($sformatf("block %0d URG, enable %b", i, 3'(en)));
      // The same flags again are no new event.
      env.write_reg(qs.name, qs.mask());
      env.write_reg("IRQ_STATUS", ir.mask());
      env.qos[i].set_snap(rand_cnt(), env.qos[i].snap.sat, env.qos[i].snap.urg_events);
      settle_check($sformatf("block %0d cleared, no new event", i));
      // CLEAR clears SAT and the flags; a flag set again is a new event.
      env.qos[i].set_snap(env.qos[i].snap.cnt, 4'hf, env.qos[i].snap.urg_events);
      settle_check($sformatf("block %0d all flags", i));
      env.write_reg(rn("QOS_COMMIT", i), env.map.get(rn("QOS_COMMIT", i)).field_mask("CLEAR"));
      settle_check($sformatf("block %0d CLEAR", i));
      env.write_reg("IRQ_STATUS", ir.mask());
      env.write_reg(qs.name, qs.mask());
      settle_check($sformatf("block %0d all cleared", i));
    end
  endtask

  task absent_blocks();
    bsn_regblock_tb_reg_map m;
    m = env.map;
    for (int unsigned i = cfg.num_ini; i < m.arr_max; i++) begin
      for (int unsigned o = 0; o < m.arr_stride; o += 4) begin
        logic   [11:0] a;
        logic   [31:0] d;
        logic          e;
        longint        t;
        a = 12'(m.arr_base + m.arr_stride * i + o);
        env.read_addr(a, d, e);
        if (e !== 1'b1)
          tb_error($sformatf("absent block %0d offset %h: read without PSLVERR", i, o));
        env.write_addr(a, '1, 4'hf, t);
      end
    end
  endtask

  virtual task body();
    for (int i = 0; i < cfg.num_ini; i++) begin
      env.qos[i].set_snap(rand_cnt(), '0, 8'($urandom));
    end
    env.quiet_clear();
    env.write_reg("IRQ_STATUS", env.map.get("IRQ_STATUS").mask());
    for (int i = 0; i < cfg.num_ini; i++) env.write_reg(rn("QOS_STATUS", i), '1);
    settle_check("counters of every block");
    for (int i = 0; i < cfg.num_ini; i++) stale_clear(i);
    for (int i = 0; i < cfg.num_ini; i++) events(i);
    absent_blocks();
    settle_check("after the absent blocks");
  endtask
endclass
