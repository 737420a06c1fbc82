// err_clear_race: a decode error that follows an ERR_STATUS clear (registers specification,
// ERR_STATUS: a snapshot taken before a clear took effect is discarded, so a clear followed by
// a new error always shows the new error; software sees the clear as done when its APB write
// completes). Per clear: the log holds an old decode error (initiator 1, its own address and
// ID); software writes ERR_STATUS.VALID = 1 (the APB driver starts it on an apb_clk edge, with no
// idle cycles); one single-beat read to an unmapped address is handshaken at initiator 0
// (synchronous) or 2 (asynchronous) at an offset swept in steps of two noc_clk cycles from two
// cycles before the write's access phase to 30 cycles after it, 17 clears per initiator; the
// log is read after each. A read whose AR handshake came after the clearing write completed
// (the PREADY edge) must be in the log: VALID 1, decode error, read, its initiator, address, ID
// and COUNT 1. An earlier one may be cleared (VALID 0) or logged the same way; the old error
// never survives the clear. The clock setting is the harness's (+apb_half, +apb_phase); the
// measured offsets and outcomes are printed.
class bsn_test_err_clear_race extends bsn_top_test;
  localparam int unsigned CLEARS = 17;
  localparam int unsigned POLLS = 60;
  localparam int unsigned VALID_B = bsn_regs_pkg::ERR_STATUS_VALID_LSB;
  longint      t_noc;
  longint      t_apb;
  int unsigned n_after;
  int unsigned n_before_logged;
  int unsigned n_before_cleared;
  int unsigned n_cases;

  function new(bsn_top_env env);
    super.new("err_clear_race", env, 1);
  endfunction

  task measure_periods();
    longint t0;
    @(posedge env.noc_cif.clk);
    t0 = $time;
    @(posedge env.noc_cif.clk);
    t_noc = $time - t0;
    @(posedge env.apb.drv.cif.clk);
    t0 = $time;
    @(posedge env.apb.drv.cif.clk);
    t_apb = $time - t0;
  endtask

  task rd(bit [11:0] a, output bit [31:0] d);
    bit e;
    env.apb.read(a, d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on the read of %03h", a));
  endtask

  // A single-beat read of initiator i to an unmapped address, admitted, not yet sent.
  function bsn_axi_txn unmapped_read(int unsigned i, tb_addr_t a, bit [7:0] id,
                                     output bsn_top_traffic_seq s);
    bsn_axi_txn t;
    s = env.traffic(i, 0);
    t = s.directed(AXI_RD, a, 8'd0, 3'(bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(i))), 1'b0, id);
    return t;
  endfunction

  // Make the log hold an old decode error of initiator 1 (if it holds none).
  task old_error(int unsigned k);
    bsn_top_traffic_seq        s;
    bsn_axi_txn                t;
    bit                 [31:0] st;
    bit                        ok;
    int unsigned               polls = 0;
    rd(bsn_regs_pkg::REG_ERR_STATUS, st);
    if (st[VALID_B]) return;
    t = unmapped_read(1, env.model.unmapped_page() + tb_addr_t'(2048 + 64 * (k % 16)), 8'd3, s);
    s.run_one(t, ok);
    do begin
      rd(bsn_regs_pkg::REG_ERR_STATUS, st);
      polls++;
    end while (!st[VALID_B] && polls < POLLS);
    if (!st[VALID_B]) bsn_tb_log::error(name, "the old decode error is not in the log");
  endtask

  // Time of the next APB access-phase end with PREADY (the transfer's completion).
  task watch_apb(output longint t_done);
    bsn_apb_vif_t v = env.apb.drv.vif;
    forever begin
      @(posedge env.apb.drv.cif.clk);
      if (v.psel === 1'b1 && v.penable === 1'b1 && v.pready === 1'b1) begin
        t_done = $time;
        return;
      end
    end
  endtask

  task one_clear(int unsigned ini, int unsigned k, int o);
    bsn_top_traffic_seq        s;
    bsn_axi_txn                t;
    bit                        ok;
    bit                        e;
    bit                 [31:0] st;
    bit                 [31:0] lo;
    bit                 [31:0] hi;
    bit                 [31:0] id;
    longint                    t_cmp;
    longint                    t_acc;
    int                        wait_n;
    int unsigned               polls = 0;
    real                       rel;
    bit                        after;
    bit                        logged;
    bit                        fields_ok;
    string                     what;
    old_error(k);
    t = unmapped_read(ini, env.model.unmapped_page() + tb_addr_t'(64 * k), 8'(k % 4), s);
    s.place(t, ok, 1'b1);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf("could not admit %s", t.sprint()));
      return;
    end
    // Access phase from one apb_clk edge after the start edge; the read is sent o noc_clk
    // cycles from its start (the driver raises ARVALID at its next edge).
    wait_n = int'((t_apb + t_noc / 2) / t_noc) + o - 1;
    if (wait_n < 0) wait_n = 0;
    @(posedge env.apb.drv.cif.clk);
    t_acc = $time + t_apb;
    fork
      env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << VALID_B, e);
      watch_apb(t_cmp);
      begin
        repeat (wait_n) @(posedge env.noc_cif.clk);
        s.send_one(t);
      end
    join
    s.wait_done(t, 20000);
    env.wait_idle(20000, 20);
    after = (t.t_addr > t_cmp);
    do begin
      rd(bsn_regs_pkg::REG_ERR_STATUS, st);
      polls++;
    end while (!st[VALID_B] && polls < (after ? POLLS : 8));
    rd(bsn_regs_pkg::REG_ERR_ADDR_LO, lo);
    rd(bsn_regs_pkg::REG_ERR_ADDR_HI, hi);
    rd(bsn_regs_pkg::REG_ERR_ID, id);
    logged = st[VALID_B];
    fields_ok = st[bsn_regs_pkg::ERR_STATUS_IS_WRITE_LSB] == 1'b0 &&
        st[bsn_regs_pkg::ERR_STATUS_KIND_LSB+:bsn_regs_pkg::ERR_STATUS_KIND_W] ==
        bsn_pkg::ERR_KIND_DECERR &&
        st[bsn_regs_pkg::ERR_STATUS_INI_LSB+:bsn_regs_pkg::ERR_STATUS_INI_W] == ini &&
        st[bsn_regs_pkg::ERR_STATUS_COUNT_LSB+:bsn_regs_pkg::ERR_STATUS_COUNT_W] == 1 &&
        {hi[7:0], lo} == t.addr && id[15:0] == 16'(t.id);
    rel = real'(t.t_addr - t_acc) / real'(t_noc);
    what = $sformatf(
        {
          "initiator %0d, clear %0d: AR handshake %0.1f noc_clk cycles after the access phase ",
          "began, %0.1f after the write completed"
        },
        ini,
        k,
        rel,
        real'(t.t_addr - t_cmp) / real'(t_noc)
    );
    $display("MEASURE err_clear_race %s: ERR_STATUS %08h", what, st);
    n_cases++;
    if (logged && !fields_ok)
      bsn_tb_log::error(name, $sformatf(
                        "%s: the log holds status %08h address %02h%08h ID %0h, not %s, count 1",
                        what,
                        st,
                        hi[7:0],
                        lo,
                        id,
                        t.sprint()
                        ));
    else if (after && !logged)
      bsn_tb_log::error(
          name, $sformatf(
          "%s: DECERR answered but the log reads %08h (the new error is gone)", what, st));
    if (after) n_after++;
    else if (logged) n_before_logged++;
    else n_before_cleared++;
    // The next clear starts from an empty log or this error.
  endtask

  virtual task body();
    int unsigned        inis[2] = '{0, 2};
    bit          [31:0] d;
    env.apb.drv.idle_max = 0;
    foreach (inis[j]) begin
      env.ini[inis[j]].tim.set_zero_wait();
      env.ini[inis[j]].tim.ready_pct = 100;
    end
    measure_periods();
    bsn_tb_log::info(name, $sformatf("noc_clk %0d ps, apb_clk %0d ps", t_noc, t_apb));
    foreach (inis[j])
      for (int unsigned k = 0; k < CLEARS; k++) one_clear(inis[j], k, -2 + 2 * int'(k));
  endtask

  virtual function void check();
    $display({"MEASURE err_clear_race %0d clears: %0d reads after the write completed; before ",
              "it: %0d logged, %0d cleared"}, n_cases, n_after, n_before_logged, n_before_cleared);
    if (n_cases != 2 * CLEARS)
      bsn_tb_log::error(name, $sformatf("%0d of %0d clears ran", n_cases, 2 * CLEARS));
  endfunction
endclass
