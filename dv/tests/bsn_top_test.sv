// bsn_top_test: base of the top-level tests.
// Function: run() lets the test set its knobs (configure), starts the environment, runs the
// test's stimulus (body), waits until everything has completed, runs the end-of-test checks and
// prints exactly one final line, TEST PASSED or TEST FAILED, then ends the simulation.
// Helpers: per-initiator traffic sequences run in parallel, plusarg scaling of transaction
// counts (+txns=<n>), noc_clk cycle waits, the identification registers and the decode-error
// log read over APB (offsets and fields from the register package).
virtual class bsn_top_test;
  string                 name;
  bsn_top_env            env;
  bsn_noc_cfg            cfg;
  int unsigned           txns;  // transactions per initiator, from +txns= or the test's default
  protected int unsigned running;

  function new(string name, bsn_top_env env, int unsigned default_txns);
    this.name = name;
    this.env  = env;
    this.cfg  = env.cfg;
    if (!$value$plusargs("txns=%d", txns)) txns = default_txns;
  endfunction

  // Knobs that must be set before the environment starts (address pools, timing).
  virtual function void configure();
  endfunction

  pure virtual task body();

  // End-of-test checks of the test itself (measurements).
  virtual function void check();
  endfunction

  task run();
    bsn_tb_log::info(name, $sformatf(
                     "configuration %s, %0d transactions per initiator", cfg.name, txns));
    configure();
    env.start();
    body();
    env.wait_idle();
    env.final_check();
    check();
    env.report();
    // The link agents (router and NI flit monitors) count their errors separately.
    if (bsn_tb_log::errors == 0 && bsn_link_pkg::tb_errors == 0) $display("TEST PASSED");
    else begin
      $display("INFO  %0t %s: %0d errors, %0d flit-level errors", $time, name, bsn_tb_log::errors,
               bsn_link_pkg::tb_errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  task noc_cycles(int unsigned n);
    repeat (n) @(posedge env.noc_cif.clk);
  endtask

  // Run every sequence in parallel and wait for all of them.
  task run_seqs(bsn_top_traffic_seq seqs[$]);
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
    while (running != 0) noc_cycles(1);
  endtask

  // Identification registers: magic number and the configuration read back over APB.
  task check_id_regs();
    bit [31:0] d;
    bit        e;
    env.apb.read(bsn_regs_pkg::REG_ID, d, e);
    if (e ||
        d[bsn_regs_pkg::ID_MAGIC_LSB+:bsn_regs_pkg::ID_MAGIC_W] != bsn_regs_pkg::ID_MAGIC_RESET)
      bsn_tb_log::error(name, $sformatf("ID register %08h (PSLVERR %0d)", d, e));
    env.apb.read(bsn_regs_pkg::REG_CFG0, d, e);
    if (e || d[bsn_regs_pkg::CFG0_MESH_X_LSB+:bsn_regs_pkg::CFG0_MESH_X_W] != cfg.mesh_x ||
        d[bsn_regs_pkg::CFG0_MESH_Y_LSB+:bsn_regs_pkg::CFG0_MESH_Y_W] != cfg.mesh_y ||
        d[bsn_regs_pkg::CFG0_NUM_INI_LSB+:bsn_regs_pkg::CFG0_NUM_INI_W] != cfg.num_ini ||
        d[bsn_regs_pkg::CFG0_NUM_TGT_LSB+:bsn_regs_pkg::CFG0_NUM_TGT_W] != cfg.num_tgt ||
        d[bsn_regs_pkg::CFG0_FLIT_BYTES_LSB+:bsn_regs_pkg::CFG0_FLIT_BYTES_W] != cfg.flit_w / 8)
      bsn_tb_log::error(name, $sformatf(
                        "CFG0 register %08h (PSLVERR %0d) does not match %s", d, e, cfg.name));
  endtask

  // One unmapped single-beat access from initiator ini on a cleared decode-error log: the log
  // must hold its address, ID, direction and initiator with a count of one, and the enabled
  // interrupt must be raised and cleared by a write of one to its status bit.
  task check_decerr_log(int unsigned ini, bit is_write);
    bsn_top_traffic_seq        s = env.traffic(ini, 0);
    bsn_axi_txn                t = s.make(is_write ? AXI_WR : AXI_RD);
    bit                 [31:0] st;
    bit                 [31:0] lo;
    bit                 [31:0] hi;
    bit                 [31:0] id;
    bit                        e;
    bit                        ok;
    int unsigned               polls = 0;
    localparam int unsigned VALID_B = bsn_regs_pkg::ERR_STATUS_VALID_LSB;
    env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << VALID_B, e);
    env.apb.write(bsn_regs_pkg::REG_IRQ_STATUS, 32'(1) << bsn_regs_pkg::IRQ_STATUS_DECERR_LSB, e);
    env.apb.write(bsn_regs_pkg::REG_IRQ_ENABLE, 32'(1) << bsn_regs_pkg::IRQ_ENABLE_DECERR_LSB, e);
    noc_cycles(200);
    if (env.ctl_vif.irq !== 1'b0)
      bsn_tb_log::error(name, "irq high with a cleared decode-error log");
    t.len   = 0;
    t.burst = BURST_INCR_C;
    t.lock  = 1'b0;
    if (is_write) t.fill_write_data();
    s.unmapped_pct = 100;
    s.place(t, ok);
    s.send_one(t);
    env.wait_idle();
    do begin
      env.apb.read(bsn_regs_pkg::REG_ERR_STATUS, st, e);
      polls++;
    end while (!st[VALID_B] && polls < 100);
    env.apb.read(bsn_regs_pkg::REG_ERR_ADDR_LO, lo, e);
    env.apb.read(bsn_regs_pkg::REG_ERR_ADDR_HI, hi, e);
    env.apb.read(bsn_regs_pkg::REG_ERR_ID, id, e);
    if (!st[VALID_B] ||
        st[bsn_regs_pkg::ERR_STATUS_IS_WRITE_LSB] != is_write ||
        st[bsn_regs_pkg::ERR_STATUS_INI_LSB+:bsn_regs_pkg::ERR_STATUS_INI_W] != ini ||
        st[bsn_regs_pkg::ERR_STATUS_COUNT_LSB+:bsn_regs_pkg::ERR_STATUS_COUNT_W] != 1 ||
        {hi[7:0], lo} != t.addr || id[15:0] != 16'(t.id))
      bsn_tb_log::error(name, $sformatf(
                        "decode-error log status %08h addr %02h%08h id %0h after %s",
                        st,
                        hi[7:0],
                        lo,
                        id,
                        t.sprint()
                        ));
    noc_cycles(20);
    if (env.ctl_vif.irq !== 1'b1) bsn_tb_log::error(name, "irq not raised by a decode error");
    env.apb.write(bsn_regs_pkg::REG_IRQ_STATUS, 32'(1) << bsn_regs_pkg::IRQ_STATUS_DECERR_LSB, e);
    noc_cycles(20);
    if (env.ctl_vif.irq !== 1'b0) bsn_tb_log::error(name, "irq still high after its W1C clear");
    env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << VALID_B, e);
    env.apb.write(bsn_regs_pkg::REG_IRQ_ENABLE, 32'h0, e);
  endtask

  // Traffic sequences of every initiator with n transactions each.
  function void all_traffic(int unsigned n, ref bsn_top_traffic_seq seqs[$]);
    seqs.delete();
    for (int unsigned i = 0; i < cfg.num_ini; i++) seqs.push_back(env.traffic(i, n));
  endfunction
endclass
