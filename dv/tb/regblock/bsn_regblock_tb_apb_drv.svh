// bsn_regblock_tb_apb_drv: APB4 manager on apb_clk. A transfer: its idle cycles (PSEL low,
// address, data and strobes random, so that a design that decodes without PSEL is seen), the
// setup phase (PSEL high, PENABLE low), then the access phase (PENABLE high) until PREADY.
// With no idle cycle the next setup phase follows the completing edge at once. PSTRB is zero on
// reads, as APB4 requires. A reset seen on apb_rst aborts the transfer (PSEL dropped), as the
// reset manager of a bus would. More than max_wait wait states (the log-clear bound of cfg)
// fail and abort the transfer.
class bsn_regblock_tb_apb_drv;
  virtual bsn_apb_if         apb;
  virtual bsn_regblock_tb_if vif;
  bsn_regblock_tb_cfg        cfg;
  bit                        busy;
  int unsigned               max_wait;
  int unsigned               n_started = 0;

  function new(virtual bsn_apb_if apb, virtual bsn_regblock_tb_if vif, bsn_regblock_tb_cfg cfg);
    this.apb = apb;
    this.vif = vif;
    this.cfg = cfg;
    busy     = 1'b0;
    max_wait = 16;
  endfunction

  function void drive_idle();
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'($urandom);
    apb.paddr   <= 12'($urandom);
    apb.pwdata  <= $urandom;
    apb.pstrb   <= 4'($urandom);
    apb.pprot   <= 3'($urandom);
  endfunction

  // Must be called right after an apb_clk edge (the environment keeps that alignment).
  task access (bsn_regblock_tb_apb_txn t);
    if (busy) tb_error("two threads use the APB driver at once");
    busy      = 1'b1;
    t.aborted = 1'b0;
    n_started++;
    for (int i = 0; i < t.idle; i++) begin
      drive_idle();
      @(posedge vif.apb_clk);
      if (vif.apb_rst !== 1'b0) begin
        abort(t);
        return;
      end
    end
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= t.write;
    apb.paddr   <= t.addr;
    apb.pwdata  <= t.write ? t.wdata : 32'($urandom);
    apb.pstrb   <= t.write ? t.strb : 4'h0;
    apb.pprot   <= t.prot;
    @(posedge vif.apb_clk);
    if (vif.apb_rst !== 1'b0) begin
      abort(t);
      return;
    end
    apb.penable <= 1'b1;
    t.wait_states = 0;
    // cfg may change its clocks after construction (a test's configure())
    max_wait      = int'(cfg.bound_ps(cfg.clr_wait_apb, cfg.clr_wait_noc) / cfg.apb_period()) + 1;
    forever begin
      @(posedge vif.apb_clk);
      if (vif.apb_rst !== 1'b0) begin
        abort(t);
        return;
      end
      if (apb.pready === 1'b1) break;
      t.wait_states++;
      if (t.wait_states > max_wait) begin
        tb_error($sformatf("no PREADY after %0d wait states: %s", max_wait, t.sprint()));
        abort(t);
        return;
      end
    end
    t.rdata     = apb.prdata;
    t.slverr    = apb.pslverr;
    t.done_time = $time;
    drive_idle();
    busy = 1'b0;
  endtask

  function void abort(bsn_regblock_tb_apb_txn t);
    t.aborted = 1'b1;
    drive_idle();
    busy = 1'b0;
  endfunction
endclass
