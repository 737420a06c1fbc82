// sw_driver: the register driver of sw/ (bsn_driver.c), called through DPI-C (bsn_sw_bridge),
// against the register block of the top, every register access one APB transfer of the agent.
// Steps, each checked against the register map, the regulator specification or the model:
// bsn_init with the interrupts enabled (returns 0; TGT_LO_CAP and IRQ_ENABLE read back as the
// driver's header says); bsn_num_ini equals the configuration's initiators; arguments out of
// range return BSN_ERR_ARG with no register write; bsn_qos_counters_clear, then bsn_qos_program
// on the asynchronous 32-bit initiator with a read token bucket of 1 byte per agent cycle and
// 64 bytes of depth (writes unregulated): the driver's register writes are the specification's
// encoding of the set, the commit write comes last after a read of QOS_COMMIT with PENDING clear
// (the integration guide's programming sequence), QOS_COMMIT then shows the commit applied, and
// bsn_qos_shadow_read returns the set; the model learns the set with the time of the commit
// write and checks every admission against it. Two back-to-back 64-byte reads: the second waits
// for its 64 tokens, so QOS_RD_STALL shows depth / rate = 64 agent cycles (within the handshake
// offsets below). Random reads and writes on every initiator: every regulator's byte counters
// equal the bytes the model saw admitted, the write and unregulated stall counters stay zero,
// QOS_RD_STALL does not decrease. An unmapped read raises irq; bsn_irq_service returns DECERR
// with the log of that read (address, ID, initiator, direction, count 1) and irq falls. An
// unmapped write shows in bsn_err_log_read, bsn_err_log_clear empties the log, and the pending
// interrupt is served. bsn_qos_counters_clear then reads all counters zero.
class bsn_test_sw_driver extends bsn_top_test;
  localparam int unsigned NUM_CFG = 14;  // bsn_qos_cfg fields, in struct order
  // Read bucket of the regulated initiator: 1 byte per agent cycle (8.8), 64 bytes deep.
  localparam int unsigned RD_RATE_FX = 256;
  localparam int unsigned RD_DEPTH = 64;
  localparam int unsigned POLLS = 200;
  // Held cycles of the second 64-byte read: its 64 tokens take RD_DEPTH * 256 / RD_RATE_FX agent
  // cycles to refill after the first read empties the bucket. Measured against that, less 2 (the
  // request reaches the regulator up to a cycle after the first admission; the model's
  // handshake offset) and plus 3 (the admission adds at most one cycle, the candidate cycle
  // counts as held, one cycle of the admission compare).
  localparam int unsigned STALL_EXP = RD_DEPTH * 256 / RD_RATE_FX;
  localparam int unsigned STALL_LO = STALL_EXP - 2;
  localparam int unsigned STALL_HI = STALL_EXP + 3;

  bsn_sw_bridge br;
  int unsigned  reg_ini;  // the regulated initiator
  int unsigned  stall_pair;  // QOS_RD_STALL after the two reads

  function new(bsn_top_env env);
    super.new("sw_driver", env, 30);
    br = new(env.apb);
  endfunction

  virtual function void configure();
    reg_ini = cfg.num_ini - 1;
    for (int unsigned i = 0; i < cfg.num_ini; i++) if (!cfg.ini_sync(i)) reg_ini = i;
    // The regulated initiator presents its next request at once, so that it waits in the
    // regulator and not in the agent.
    env.ini[reg_ini].tim.set_zero_wait();
  endfunction

  protected function void fail(string msg);
    bsn_tb_log::error(name, msg);
  endfunction

  protected function bit [11:0] qos_reg(int unsigned ini, bit [11:0] ofs);
    return bsn_regs_pkg::REG_QOS_BASE + bsn_regs_pkg::REG_QOS_STRIDE * 12'(ini) + ofs;
  endfunction

  protected task apb_rd(bit [11:0] addr, output bit [31:0] d);
    bit e;
    env.apb.read(addr, d, e);
    if (e) fail($sformatf("PSLVERR on the read of 0x%03h", addr));
  endtask

  // The register values the specification gives for a setting set (register map, QoS
  // regulators), by offset inside the regulator's block.
  protected function void encode(int unsigned c[NUM_CFG], output bit [31:0] v[bit [11:0]]);
    v.delete();
    v[bsn_regs_pkg::REG_QOS_CTRL] = 32'(c[0]) << bsn_regs_pkg::QOS_CTRL_RD_EN_LSB |
        32'(c[1]) << bsn_regs_pkg::QOS_CTRL_WR_EN_LSB |
        32'(c[8]) << bsn_regs_pkg::QOS_CTRL_RD_OVR_EN_LSB |
        32'(c[9]) << bsn_regs_pkg::QOS_CTRL_WR_OVR_EN_LSB |
        32'(c[10]) << bsn_regs_pkg::QOS_CTRL_RD_OVR_QOS_LSB |
        32'(c[11]) << bsn_regs_pkg::QOS_CTRL_WR_OVR_QOS_LSB |
        32'(c[13]) << bsn_regs_pkg::QOS_CTRL_URG_QOS_LSB;
    v[bsn_regs_pkg::REG_QOS_RD_RATE] = 32'(c[2]) << bsn_regs_pkg::QOS_RD_RATE_RATE_LSB;
    v[bsn_regs_pkg::REG_QOS_WR_RATE] = 32'(c[3]) << bsn_regs_pkg::QOS_WR_RATE_RATE_LSB;
    v[bsn_regs_pkg::REG_QOS_RD_DEPTH] = 32'(c[4]) << bsn_regs_pkg::QOS_RD_DEPTH_DEPTH_LSB;
    v[bsn_regs_pkg::REG_QOS_WR_DEPTH] = 32'(c[5]) << bsn_regs_pkg::QOS_WR_DEPTH_DEPTH_LSB;
    v[bsn_regs_pkg::REG_QOS_OUTST] = 32'(c[6]) << bsn_regs_pkg::QOS_OUTST_RD_MAX_LSB |
        32'(c[7]) << bsn_regs_pkg::QOS_OUTST_WR_MAX_LSB;
    v[bsn_regs_pkg::REG_QOS_URG] = 32'(c[12]) << bsn_regs_pkg::QOS_URG_BOUND_LSB;
  endfunction

  // bsn_qos_program's accesses against the programming sequence: a read of QOS_COMMIT with
  // PENDING clear before the first setting write, each setting register written once with its
  // encoding, then one COMMIT write, the last write.
  protected function void check_program_accesses(int unsigned ini, int unsigned c[NUM_CFG],
                                                 output longint t_commit);
    bit [31:0] exp                                                      [bit [11:0]];
    bit        seen                                                     [bit [11:0]];
    bit        pending_read = 1'b0;
    bit        wrote = 1'b0;
    int        n_commit = 0;
    bit [11:0] commit_addr = qos_reg(ini, bsn_regs_pkg::REG_QOS_COMMIT);
    t_commit = 0;
    encode(c, exp);
    for (int unsigned k = br.call_first; k < br.acc.size(); k++) begin
      bsn_sw_bridge::acc_t        a = br.acc[k];
      bit                  [11:0] ofs = a.addr - qos_reg(ini, 12'h0);
      if (!a.write) begin
        if (a.addr == commit_addr && !wrote && !a.data[bsn_regs_pkg::QOS_COMMIT_PENDING_LSB])
          pending_read = 1'b1;
        continue;
      end
      if (n_commit != 0) fail($sformatf("write to 0x%03h after the commit write", a.addr));
      if (a.addr == commit_addr) begin
        if (a.data != 32'(1) << bsn_regs_pkg::QOS_COMMIT_COMMIT_LSB)
          fail($sformatf("QOS_COMMIT written with %08h", a.data));
        n_commit++;
        t_commit = a.t;
        continue;
      end
      wrote = 1'b1;
      if (a.addr < qos_reg(ini, 12'h0) || !exp.exists(ofs)) begin
        fail($sformatf("bsn_qos_program wrote 0x%03h, not a setting register", a.addr));
        continue;
      end
      if (seen.exists(ofs)) fail($sformatf("setting register +0x%02h written twice", ofs));
      seen[ofs] = 1'b1;
      if (a.data != exp[ofs])
        fail($sformatf(
             "setting register +0x%02h written with %08h, the set encodes %08h",
             ofs,
             a.data,
             exp[ofs]
             ));
    end
    if (seen.num() != exp.num())
      fail($sformatf("%0d of the %0d setting registers written", seen.num(), exp.num()));
    if (n_commit != 1) fail($sformatf("%0d commit writes", n_commit));
    if (!pending_read) fail("no read of QOS_COMMIT with PENDING clear before the setting writes");
  endfunction

  protected task program_regulator(int unsigned ini, int unsigned c[NUM_CFG]);
    int unsigned                   args     [$];
    longint                        t_commit;
    bit                     [31:0] d;
    bsn_qos_acct::qos_set_t        s;
    args.push_back(ini);
    foreach (c[k]) args.push_back(c[k]);
    args.push_back(POLLS);
    br.call(bsn_sw_bridge::OP_QOS_PROGRAM, args);
    if (br.ret() != bsn_sw_bridge::BSN_OK)
      fail($sformatf("bsn_qos_program returned %0d", br.ret()));
    check_program_accesses(ini, c, t_commit);
    // The model's accounting checks every admission against the set from its commit on.
    s          = bsn_qos_prog::make_set(c[0][0], c[2], c[4], c[1][0], c[3], c[5], c[6], c[7]);
    s.t_commit = t_commit;
    env.model.qos.add_set(ini, s);
    apb_rd(qos_reg(ini, bsn_regs_pkg::REG_QOS_COMMIT), d);
    if (d[bsn_regs_pkg::QOS_COMMIT_PENDING_LSB] ||
        d[bsn_regs_pkg::QOS_COMMIT_EPOCH_LSB+:bsn_regs_pkg::QOS_COMMIT_EPOCH_W] != 1)
      fail($sformatf("QOS_COMMIT %08h after the first commit: not applied once", d));
    br.call(bsn_sw_bridge::OP_QOS_SHADOW_READ, {ini});
    if (br.ret() != bsn_sw_bridge::BSN_OK)
      fail($sformatf("bsn_qos_shadow_read returned %0d", br.ret()));
    foreach (c[k])
      if (br.res[k+1] != c[k])
        fail($sformatf("bsn_qos_shadow_read field %0d is %0d, programmed %0d", k, br.res[k+1], c[k]
             ));
  endtask

  // Counters of ini through the driver: [0] rd_bytes, [1] wr_bytes, [2] rd_stall, [3] wr_stall.
  protected task read_counters(int unsigned ini, output int unsigned cnt[4]);
    br.call(bsn_sw_bridge::OP_QOS_COUNTERS_READ, {ini});
    if (br.ret() != bsn_sw_bridge::BSN_OK)
      fail($sformatf("bsn_qos_counters_read(%0d) returned %0d", ini, br.ret()));
    for (int k = 0; k < 4; k++) cnt[k] = br.res[k+1];
  endtask

  // Byte counters against the model; stall counters zero where the regulator never holds.
  protected task check_counters(int unsigned ini, bit rd_regulated, output int unsigned cnt[4]);
    read_counters(ini, cnt);
    bsn_tb_log::info(name, $sformatf(
                     "initiator %0d: bytes read %0d write %0d (model %0d / %0d), stall %0d / %0d",
                     ini,
                     cnt[0],
                     cnt[1],
                     env.model.qos.bytes[ini][0],
                     env.model.qos.bytes[ini][1],
                     cnt[2],
                     cnt[3]
                     ));
    if (longint'(cnt[0]) != env.model.qos.bytes[ini][0] ||
        longint'(cnt[1]) != env.model.qos.bytes[ini][1])
      fail($sformatf(
           "initiator %0d: QOS_RD_BYTES %0d / QOS_WR_BYTES %0d, model %0d / %0d",
           ini,
           cnt[0],
           cnt[1],
           env.model.qos.bytes[ini][0],
           env.model.qos.bytes[ini][1]
           ));
    if ((!rd_regulated && cnt[2] != 0) || cnt[3] != 0)
      fail($sformatf(
           "initiator %0d: stall counters %0d / %0d where the regulator holds nothing",
           ini,
           cnt[2],
           cnt[3]
           ));
  endtask

  // One unmapped single-beat access from ini; returns it once it has completed.
  protected task unmapped(int unsigned ini, bit is_write, output bsn_axi_txn t);
    bsn_top_traffic_seq s = env.traffic(ini, 0);
    bit                 ok;
    t       = s.make(is_write ? AXI_WR : AXI_RD);
    t.len   = 0;
    t.burst = BURST_INCR_C;
    t.lock  = 1'b0;
    if (is_write) t.fill_write_data();
    s.unmapped_pct = 100;
    s.place(t, ok);
    s.send_one(t);
    env.wait_idle();
  endtask

  // An error log (results 1..7 of the last call) against access t of initiator ini.
  protected function void check_log(string what, int unsigned ini, bsn_axi_txn t, bit is_write);
    bit [63:0] addr = {br.res[6], br.res[5]};
    if (br.res[1] != 1 || br.res[2] != 32'(is_write) || br.res[3] != ini || br.res[4] != 1 ||
        addr != 64'(t.addr) || br.res[7] != 32'(t.id))
      fail($sformatf(
           "%s: log valid %0d write %0d ini %0d count %0d addr %010h id %0h after %s",
           what,
           br.res[1],
           br.res[2],
           br.res[3],
           br.res[4],
           addr,
           br.res[7],
           t.sprint()
           ));
  endfunction

  protected task wait_irq(bit level, int unsigned max_cycles = 2000);
    for (int unsigned c = 0; c < max_cycles && env.ctl_vif.irq !== level; c++) noc_cycles(1);
    if (env.ctl_vif.irq !== level)
      fail($sformatf("irq not %0d after %0d cycles", level, max_cycles));
  endtask

  protected task init_and_args();
    bit [31:0] d;
    int unsigned lo_cap = 3;
    bit [31:0] irq_all = 32'(1) << bsn_regs_pkg::IRQ_ENABLE_DECERR_LSB |
        32'(1) << bsn_regs_pkg::IRQ_ENABLE_QOS_SAT_LSB | 32'(1) << bsn_regs_pkg::IRQ_ENABLE_QOS_URG_LSB;
    br.call(bsn_sw_bridge::OP_INIT, {lo_cap, 1});
    if (br.ret() != 0) fail($sformatf("bsn_init returned %0d", br.ret()));
    apb_rd(bsn_regs_pkg::REG_TGT_LO_CAP, d);
    if (d != 32'(lo_cap)) fail($sformatf("TGT_LO_CAP %08h after bsn_init(%0d)", d, lo_cap));
    apb_rd(bsn_regs_pkg::REG_IRQ_ENABLE, d);
    if (d != irq_all) fail($sformatf("IRQ_ENABLE %08h after bsn_init, expected %08h", d, irq_all));
    br.call(bsn_sw_bridge::OP_NUM_INI);
    if (br.res[0] != cfg.num_ini)
      fail($sformatf("bsn_num_ini %0d, configuration %0d", br.res[0], cfg.num_ini));
    // Out of range: no such regulator, node or port; nothing written.
    br.call(bsn_sw_bridge::OP_QOS_COUNTERS_CLEAR, {cfg.num_ini, POLLS});
    if (br.ret() != bsn_sw_bridge::BSN_ERR_ARG)
      fail($sformatf("bsn_qos_counters_clear(%0d) returned %0d", cfg.num_ini, br.ret()));
    br.call(bsn_sw_bridge::OP_CONG_READ, {cfg.mesh_x * cfg.mesh_y, 0, POLLS});
    if (br.ret() != bsn_sw_bridge::BSN_ERR_ARG)
      fail($sformatf("bsn_cong_read of node %0d returned %0d", cfg.mesh_x * cfg.mesh_y, br.ret()));
    br.call(bsn_sw_bridge::OP_CONG_READ, {0, 5, POLLS});
    if (br.ret() != bsn_sw_bridge::BSN_ERR_ARG)
      fail($sformatf("bsn_cong_read of port 5 returned %0d", br.ret()));
    // Congestion base back to its reset value, one read-out with the selection shown.
    br.call(bsn_sw_bridge::OP_CONG_BASE_SET, {bsn_regs_pkg::CONG_BASE_BASE_RESET});
    apb_rd(bsn_regs_pkg::REG_CONG_BASE, d);
    if (d != 32'(bsn_regs_pkg::CONG_BASE_BASE_RESET)) fail($sformatf("CONG_BASE %08h", d));
    br.call(bsn_sw_bridge::OP_CONG_READ, {0, 0, POLLS});
    if (br.ret() != bsn_sw_bridge::BSN_OK) fail($sformatf("bsn_cong_read returned %0d", br.ret()));
  endtask

  // Two 64-byte reads back to back on the regulated initiator: the second waits for its tokens.
  protected task read_pair();
    bsn_top_traffic_seq s = env.traffic(reg_ini, 0);
    int unsigned        cnt                                           [4];
    int unsigned        beats = RD_DEPTH / cfg.ini_bus_bytes(reg_ini);
    for (int unsigned k = 0; k < 2; k++) begin
      bsn_axi_txn t = s.make(AXI_RD);
      bit         ok;
      t.len   = 8'(beats - 1);
      t.size  = 3'($clog2(cfg.ini_bus_bytes(reg_ini)));
      t.burst = BURST_INCR_C;
      t.lock  = 1'b0;
      t.addr  = tb_addr_t'(RD_DEPTH * k);
      s.place(t, ok);
      if (!ok) fail("no address for a read of the pair");
      s.send_one(t);
    end
    env.wait_idle();
    noc_cycles(200);
    check_counters(reg_ini, 1'b1, cnt);
    stall_pair = cnt[2];
    if (stall_pair < STALL_LO || stall_pair > STALL_HI)
      fail($sformatf(
           "QOS_RD_STALL %0d after two %0d-byte reads at %0d/256 bytes per cycle: expected %0d %s",
           stall_pair,
           RD_DEPTH,
           RD_RATE_FX,
           STALL_EXP,
           $sformatf(
               "(%0d to %0d)", STALL_LO, STALL_HI
           )
           ));
  endtask

  protected task random_traffic();
    bsn_top_traffic_seq seqs[$];
    int unsigned        cnt [4];
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].write_pct   = 50;
      seqs[i].max_out     = 8;
      seqs[i].proto.id_hi = 3;
    end
    run_seqs(seqs);
    env.wait_idle();
    noc_cycles(200);
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      check_counters(i, i == reg_ini, cnt);
      if (i == reg_ini && cnt[2] < stall_pair)
        fail($sformatf("QOS_RD_STALL fell from %0d to %0d without a clear", stall_pair, cnt[2]));
    end
  endtask

  protected task interrupts();
    bsn_axi_txn        t;
    bit         [31:0] decerr = 32'(1) << bsn_regs_pkg::IRQ_STATUS_DECERR_LSB;
    if (env.ctl_vif.irq !== 1'b0) fail("irq high before any decode error");
    // Unmapped read: the interrupt, served by the driver.
    unmapped(0, 1'b0, t);
    wait_irq(1'b1);
    br.call(bsn_sw_bridge::OP_IRQ_SERVICE);
    if (br.res[0] != decerr) fail($sformatf("bsn_irq_service returned %08h", br.res[0]));
    check_log("bsn_irq_service", 0, t, 1'b0);
    if (br.res[8] != 0 || br.res[9] != 0)
      fail($sformatf("bsn_irq_service: regulator events %0h / %0h", br.res[8], br.res[9]));
    wait_irq(1'b0, 40);
    br.call(bsn_sw_bridge::OP_ERR_LOG_READ);
    if (br.res[1] != 0 || br.res[4] != 0)
      fail($sformatf("log valid %0d count %0d after bsn_irq_service", br.res[1], br.res[4]));
    // Unmapped write of the regulated initiator: log read and clear by the driver.
    unmapped(reg_ini, 1'b1, t);
    for (int unsigned p = 0; p < 50; p++) begin
      br.call(bsn_sw_bridge::OP_ERR_LOG_READ);
      if (br.res[1] == 1) break;
    end
    check_log("bsn_err_log_read", reg_ini, t, 1'b1);
    br.call(bsn_sw_bridge::OP_ERR_LOG_CLEAR);
    for (int unsigned p = 0; p < 50; p++) begin
      br.call(bsn_sw_bridge::OP_ERR_LOG_READ);
      if (br.res[1] == 0) break;
    end
    if (br.res[1] != 0) fail("log still valid after bsn_err_log_clear");
    // The log clear leaves the status bit: the interrupt stays until it is served.
    wait_irq(1'b1, 40);
    br.call(bsn_sw_bridge::OP_IRQ_SERVICE);
    if (br.res[0] != decerr) fail($sformatf("bsn_irq_service returned %08h", br.res[0]));
    wait_irq(1'b0, 40);
  endtask

  virtual task body();
    int unsigned c  [NUM_CFG] = '{default: 0};
    int unsigned cnt[      4];
    env.qos.measure_periods(env.ini_cif);
    init_and_args();
    // An initiator never programmed reads its reset set (all zero).
    br.call(bsn_sw_bridge::OP_QOS_SHADOW_READ, {0});
    for (int k = 1; k <= NUM_CFG; k++)
      if (br.res[k] != 0) fail($sformatf("initiator 0: shadow field %0d is %0d", k - 1, br.res[k]));
    br.call(bsn_sw_bridge::OP_QOS_COUNTERS_CLEAR, {reg_ini, POLLS});
    if (br.ret() != bsn_sw_bridge::BSN_OK)
      fail($sformatf("bsn_qos_counters_clear returned %0d", br.ret()));
    c[0] = 1;  // rd_en
    c[2] = RD_RATE_FX;
    c[4] = RD_DEPTH;
    program_regulator(reg_ini, c);
    read_pair();
    random_traffic();
    interrupts();
    br.call(bsn_sw_bridge::OP_QOS_COUNTERS_CLEAR, {reg_ini, POLLS});
    if (br.ret() != bsn_sw_bridge::BSN_OK)
      fail($sformatf("bsn_qos_counters_clear returned %0d", br.ret()));
    read_counters(reg_ini, cnt);
    if (cnt != '{0, 0, 0, 0})
      fail($sformatf("counters %0d %0d %0d %0d after the clear", cnt[0], cnt[1], cnt[2], cnt[3]));
  endtask

  virtual function void check();
    $display("MEASURE make test, top test %s: %0d driver register accesses, QOS_RD_STALL %0d %s",
             name, br.acc.size(), stall_pair, $sformatf("after two %0d-byte reads (expected %0d)",
                                                        RD_DEPTH, STALL_EXP));
  endfunction
endclass
