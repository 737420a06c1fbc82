// par_inject: the error-injection register flips one data parity bit, once, and the fabric
// detects it where the data leaves (error-protection specification, data parity and error
// injection). For every initiator and every granule of the flit: (1) armed at the initiator's
// NI, the next W beat it sends (the first beat of one directed write to a random target) has a
// wrong parity bit on that granule; the target port shows WPOISON on that granule of that beat
// and on nothing else, data and BRESP unchanged; DONE is set; the log holds DATA_W at the target
// node, port L; the DATA_W counter is one and every other zero; IRQ_STATUS.DPAR is set, raises
// irq with its enable and clears by W1C; a write of one to RAS_LOG.VALID clears log and
// counters. (2) armed at the target NI, its next R beat (the first beat of one directed read
// from the initiator, which starts in that granule when the port is narrower than the flit) has
// the flip; the initiator port shows RPOISON on the bytes of that granule (of a burst that a
// narrow port's upsizer does not pack, on its first beat only), RDATA and RRESP unchanged; the
// log holds DATA_R at the initiator node. A re-ARM clears DONE. An ARM for a node without an NI
// and an ARM of KIND 3 set DONE without injecting. The model checks data, poison and responses
// of both transactions.
class bsn_test_par_inject extends bsn_test_ras_base;
  function new(bsn_top_env env);
    super.new("par_inject", env, 1);
  endfunction

  virtual function void configure();
    env.use_poison(0);
  endfunction

  task one_case(int unsigned ini, int unsigned tgt, int unsigned gran, bit is_write);
    bsn_top_traffic_seq s;
    bsn_axi_txn t;
    bit ok;
    longint cyc;
    int unsigned exp[NUM_KINDS] = '{default: 0};
    int unsigned ini_node = cfg.ini_nodes[ini];
    int unsigned tgt_node = cfg.tgt_nodes[tgt];
    int unsigned fb = cfg.flit_w / 8;
    tb_addr_t a;
    string ch = "R";
    string what = $sformatf(
        "%s injection, initiator %0d, target %0d, granule %0d", ch, ini, tgt, gran
    );
    if (is_write) what = {"W", what.substr(1, what.len() - 1)};
    ras_clear();
    check_counts({what, ", after the clear"}, exp);
    // A read from a port narrower than the flit starts in the injected granule: the target
    // flips granule gran of its first R beat, and a narrow first beat has active lanes in the
    // granule of its start address only (a granule without active lanes carries no poison).
    a = env.model.own_page(ini, tgt) + tb_addr_t'($urandom_range(31) * 64);
    if (!is_write && cfg.ini_bus_bytes(ini) < fb) a += tb_addr_t'(8 * gran);
    make_at(ini, tgt, is_write ? AXI_WR : AXI_RD, 8'($urandom_range(3)), a, s, t, ok);
    if (!ok) return;
    if (is_write) t.inj_gran = int'(gran);
    else if (cfg.ini_bus_bytes(ini) < fb && !(t.cache[1] && !t.lock)) begin
      // A narrow port's burst that the upsizer does not pack (non-modifiable or exclusive)
      // travels one agent beat per target beat: the flipped first target beat carries the first
      // agent beat only (adapter document, R), and the later beats come from clean target beats.
      t.inj_lo = t.addr & ~tb_addr_t'(cfg.ini_bus_bytes(ini) - 1);
      t.inj_hi = t.inj_lo + tb_addr_t'(cfg.ini_bus_bytes(ini) - 1);
    end else begin
      // The first R beat at the target is the flit-wide word that holds the start address (a
      // packed burst's first window).
      t.inj_lo = (t.addr & ~tb_addr_t'(fb - 1)) + tb_addr_t'(8 * gran);
      t.inj_hi = t.inj_lo + 7;
    end
    inj_arm(is_write ? ini_node : tgt_node, INJ_DPAR, gran);
    send_wait(s, t, cyc);
    env.wait_idle(400000, 20);
    inj_check_done(what);
    check_log(what, is_write ? KIND_DATA_W : KIND_DATA_R, is_write ? tgt_node : ini_node, 0);
    exp[is_write?KIND_DATA_W : KIND_DATA_R] = 1;
    check_counts(what, exp);
    check_irq(what, 32'(1) << bsn_regs_pkg::IRQ_STATUS_DPAR_LSB);
    // The clear of the log clears every counter too.
    wr(bsn_regs_pkg::REG_RAS_LOG, 32'(1) << bsn_regs_pkg::RAS_LOG_VALID_LSB);
    noc_cycles(40);
    begin
      bit          [31:0] d;
      int unsigned        zero[NUM_KINDS] = '{default: 0};
      rd(bsn_regs_pkg::REG_RAS_LOG, d);
      if (d[bsn_regs_pkg::RAS_LOG_VALID_LSB])
        bsn_tb_log::error(name, $sformatf("%s: RAS_LOG %08h still valid after its clear", what, d));
      check_counts({what, ", after the log clear"}, zero);
    end
  endtask

  virtual task body();
    int unsigned par_n = cfg.flit_w / 64;
    for (int unsigned i = 0; i < cfg.num_ini; i++)
      for (int unsigned g = 0; g < par_n; g++) begin
        int unsigned tgt;
        if (!ini_selected(i)) continue;
        tgt = $urandom_range(cfg.num_tgt - 1);
        one_case(i, tgt, g, 1'b1);
        one_case(i, tgt, g, 1'b0);
      end
    // An ARM that cannot inject (a node without an NI, here outside the mesh; KIND 3) injects
    // nothing and completes at once: DONE set; the traffic below finds nothing armed.
    wr(bsn_regs_pkg::REG_RAS_INJ,
       (32'(63) << bsn_regs_pkg::RAS_INJ_NODE_LSB) | (32'(1) << bsn_regs_pkg::RAS_INJ_ARM_LSB));
    inj_check_done("ARM for a node without an NI");
    wr(bsn_regs_pkg::REG_RAS_INJ,
       (32'(cfg.ini_nodes[0]) << bsn_regs_pkg::RAS_INJ_NODE_LSB) |
       (32'(3) << bsn_regs_pkg::RAS_INJ_KIND_LSB) | (32'(1) << bsn_regs_pkg::RAS_INJ_ARM_LSB));
    inj_check_done("ARM of KIND 3");
    // Traffic after the injections: nothing is poisoned and nothing logged.
    begin
      bsn_top_traffic_seq        seqs[$];
      bit                 [31:0] d;
      all_traffic(10, seqs);
      foreach (seqs[i]) seqs[i].proto.excl_pct = 0;
      run_seqs(seqs);
      env.wait_idle();
      rd(bsn_regs_pkg::REG_RAS_LOG, d);
      if (d[bsn_regs_pkg::RAS_LOG_VALID_LSB])
        bsn_tb_log::error(name, $sformatf("RAS_LOG %08h after traffic with nothing armed", d));
    end
  endtask
endclass
