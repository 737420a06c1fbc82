// bsn_regblock_tb_env: environment of the register-block tests: the register map, the model,
// the APB driver and monitor, the decode-error driver and the tgt_lo_cap monitor, with the
// reset sequence and register access helpers. Both resets are asserted together (on their own
// clock edges) and held for reset_cycles cycles of each clock, as the synchronizer
// specification asks; the APB driver stays aligned to apb_clk edges between calls.
class bsn_regblock_tb_env;
  bsn_regblock_tb_cfg        cfg;
  virtual bsn_regblock_tb_if vif;
  virtual bsn_apb_if         apb;
  bsn_regblock_tb_reg_map    map;
  bsn_regblock_tb_model      model;
  bsn_regblock_tb_apb_drv    drv;
  bsn_regblock_tb_apb_mon    mon;
  bsn_regblock_tb_err_drv    err;
  bsn_regblock_tb_cap_mon    cap;
  virtual bsn_qos_cfg_if     qos_vif            [MAX_INI];
  bsn_regblock_tb_qos_sub    qos                [MAX_INI];
  bit                        map_ok;
  longint                    reset_release_time;

  function new(bsn_regblock_tb_cfg cfg, virtual bsn_regblock_tb_if vif, virtual bsn_apb_if apb);
    this.cfg = cfg;
    this.vif = vif;
    this.apb = apb;
    map      = new();
  endfunction

  // Called after the test has applied its settings.
  function void build();
    map.num_blocks = cfg.num_ini;
    map_ok         = map.load(cfg.regs_tsv);
    model          = new(cfg, map);
    for (int i = 0; i < cfg.num_ini; i++) begin
      qos[i]           = new(i, qos_vif[i], vif, model);
      model.qos_sub[i] = qos[i];
    end
    drv = new(apb, vif, cfg);
    mon = new(apb, vif, map, model, cfg);
    err = new(vif, cfg, model);
    cap = new(vif, model);
  endfunction

  task start();
    vif.apb_half_ps   = cfg.apb_half_ps;
    vif.noc_half_ps   = cfg.noc_half_ps;
    vif.noc_offset_ps = cfg.noc_offset_ps;
    vif.clk_run       = 1'b1;
    fork
      mon.run();
      cap.run();
    join_none
    for (int i = 0; i < cfg.num_ini; i++) begin
      automatic int k = i;
      fork
        qos[k].run();
      join_none
    end
  endtask

  // Both resets, asserted and released together on their own clock edges.
  task reset();
    model.reset_assert();
    fork
      begin
        @(posedge vif.apb_clk);
        vif.apb_rst <= 1'b1;
        drv.drive_idle();
      end
      begin
        @(posedge vif.noc_clk);
        vif.noc_rst <= 1'b1;
        err.drive_idle();
      end
    join
    repeat (cfg.reset_cycles) @(posedge vif.apb_clk);
    repeat (cfg.reset_cycles) @(posedge vif.noc_clk);
    model.reset_release($time);
    fork
      begin
        @(posedge vif.apb_clk);
        vif.apb_rst <= 1'b0;
      end
      begin
        @(posedge vif.noc_clk);
        vif.noc_rst <= 1'b0;
      end
    join
    reset_release_time   = $time;
    model.cap_valid_from = $time + cfg.bound_ps(cfg.cap_lat_apb, cfg.cap_lat_noc);
    @(posedge vif.apb_clk);
  endtask

  // Let every crossing deliver its latest word.
  task settle();
    repeat (cfg.settle_noc) @(posedge vif.noc_clk);
    repeat (cfg.settle_apb) @(posedge vif.apb_clk);
    // Commits and clears the regulators still have to apply keep the state open.
    for (int i = 0; i < cfg.num_ini; i++) begin
      int unsigned n;
      n = 0;
      while (qos[i].busy() && n < 4000) begin
        @(posedge vif.apb_clk);
        n++;
      end
      if (qos[i].busy()) tb_error($sformatf("regulator %0d: commit or clear not finished", i));
    end
    repeat (cfg.settle_apb) @(posedge vif.apb_clk);
    model.settled();
  endtask

  // Drive one congestion input (node, port) from the next noc_clk edge on.
  task set_cong(int unsigned node, int unsigned port, logic [7:0] v);
    @(posedge vif.noc_clk);
    vif.cong_value[node][port] <= v;
    model.set_cong(node, port, v);
  endtask

  task wait_apb(int unsigned n);
    repeat (n) @(posedge vif.apb_clk);
  endtask

  // Re-align to an apb_clk edge (after waiting on the other clock).
  task align_apb();
    @(posedge vif.apb_clk);
  endtask

  task access (bsn_regblock_tb_apb_txn t);
    t.rand_timing(cfg.max_idle, cfg.idle_zero_pct);
    drv.access(t);
  endtask

  task read_addr(logic [11:0] addr, output logic [31:0] data, output logic slverr);
    bsn_regblock_tb_apb_txn t;
    t = new(1'b0, addr);
    access (t);
    data   = t.rdata;
    slverr = t.slverr;
  endtask

  task write_addr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf,
                  output longint done_time);
    bsn_regblock_tb_apb_txn t;
    t = new(1'b1, addr, data, strb);
    access (t);
    done_time = t.done_time;
  endtask

  task read_reg(string name, output logic [31:0] data);
    logic slverr;
    read_addr(12'(map.get(name).offset), data, slverr);
  endtask

  task write_reg(string name, logic [31:0] data, logic [3:0] strb = 4'hf);
    longint t;
    write_addr(12'(map.get(name).offset), data, strb, t);
  endtask

  // Read a register and compare it with the model (where the specification fixes its value).
  task check_reg(string name, string ctx);
    bsn_regblock_tb_reg        r;
    logic               [31:0] data;
    logic               [31:0] exp;
    r = map.get(name);
    read_reg(name, data);
    if (!model.expect_read(12'(r.offset), exp)) return;
    if (data !== exp) tb_error({ctx, ": ", r.diff_str(data, exp)});
  endtask

  task check_all_regs(string ctx);
    foreach (map.regs[i]) check_reg(map.regs[i].name, ctx);
  endtask

  // irq against the model; only after settle().
  function void check_irq(string ctx);
    bit    exp;
    string msg;
    exp = model.irq_level();
    msg = $sformatf(
        "irq %b, expected %b (IRQ_STATUS %b, IRQ_ENABLE %b)",
        vif.irq,
        exp,
        model.irq_status,
        model.irq_enable()
    );
    if (vif.irq !== exp) tb_error({ctx, ": ", msg});
  endfunction

  task clear_log();
    write_reg("ERR_STATUS", map.get("ERR_STATUS").field_mask("VALID"));
  endtask

  task clear_irq();
    write_reg("IRQ_STATUS", map.get("IRQ_STATUS").field_mask("DECERR"));
  endtask

  task set_irq_enable(bit en);
    write_reg("IRQ_ENABLE", map.get("IRQ_ENABLE").put('0, "DECERR", en));
  endtask

  // Clear the log and the interrupt status and let both settle: a quiet starting point.
  task quiet_clear();
    settle();
    align_apb();
    clear_log();
    settle();
    align_apb();
    clear_irq();
    settle();
    align_apb();
  endtask

  // Poll ERR_STATUS until VALID reads 1; returns the time of that read or NEVER after bound_ps.
  task poll_err_valid(longint since, longint bound_ps, output longint seen,
                      output logic [31:0] data);
    bsn_regblock_tb_reg r;
    logic               slverr;
    r    = map.get("ERR_STATUS");
    seen = NEVER;
    forever begin
      bsn_regblock_tb_apb_txn t;
      t = new(1'b0, 12'(r.offset));
      t.rand_timing(0, 100);
      drv.access(t);
      data = t.rdata;
      if (r.get(t.rdata, "VALID") == 1) begin
        seen = t.done_time;
        return;
      end
      if ($time - since > bound_ps) return;
    end
  endtask

  function void report();
    string apb_msg;
    string ev_msg;
    apb_msg = $sformatf(
        "APB: %0d reads, %0d writes, %0d PSLVERR, %0d unmapped writes",
        mon.n_reads,
        mon.n_writes,
        mon.n_slverr,
        mon.n_unmapped_wr
    );
    ev_msg = $sformatf(
        "decode-error events: %0d in %0d cycles; tgt_lo_cap changes: %0d",
        err.n_events,
        err.n_cycles,
        cap.n_changes
    );
    tb_info(apb_msg);
    tb_info(ev_msg);
    if (mon.n_clr_writes != 0) begin
      tb_info($sformatf(
              "log clears: %0d, %0d to %0d wait states (%s)",
              mon.n_clr_writes,
              mon.clr_wait_min,
              mon.clr_wait_max,
              cfg.clocks_str()
              ));
    end
  endfunction
endclass
