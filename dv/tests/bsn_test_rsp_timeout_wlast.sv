// rsp_timeout_wlast: a write whose reorder-buffer slot times out while its W beats still arrive
// (error-protection specification, response timeout: an expired slot is released toward the
// agent in its ID order like any other response; AMBA AXI4, write response dependencies: BVALID
// only after the WLAST handshake of its write). Initiator 0, RAS_TO PRESCALE 3, BOUND 3 (expiry
// 12 to 16 cycles after the reservation), RAS_CTRL 0x7. Per round one INCR write, AWLEN 7, AWSIZE
// 3, to the target; the manager drives the W beats with WVALID high on about one cycle in ten
// (gaps of 1 to 17 cycles), the subordinate answers B 200 cycles after the last W beat. The
// write completes SLVERR (its slot expired) and its BVALID is first seen only after the WLAST
// handshake; the late B is dropped. The test samples the initiator port itself: the W beats
// handshaken before BVALID are printed. The write reaches the subordinate once and its bytes land
// (end-of-test memory comparison); the target side of the model is off (the local B may come
// before the target's last W beat).
class bsn_test_rsp_timeout_wlast extends bsn_test_ras_base;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned B_LAT = 200;
  localparam int unsigned INI = 0;
  int unsigned n_ok_rounds;

  function new(bsn_top_env env);
    super.new("rsp_timeout_wlast", env, 1);
  endfunction

  virtual function void configure();
    // The target side of this write is judged by the memory comparison and the counts here.
    foreach (env.tgt[t]) env.tgt[t].mon.listeners.delete();
  endfunction

  // Sample the initiator port at its clock (values before each edge, as the monitor does) until
  // the first B handshake; beats: W beats handshaken before the first edge with BVALID high;
  // wlast_seen: the WLAST handshake came at an earlier edge than that first BVALID.
  task watch(output int unsigned beats, output bit wlast_seen, output bit [1:0] bresp);
    bsn_axi_vif_t v = env.ini[INI].drv.vif;
    bsn_clk_vif_t c = env.ini_cif[INI];
    bit           b_seen = 1'b0;
    longint       n = 0;
    beats      = 0;
    wlast_seen = 1'b0;
    bresp      = 2'b00;
    forever begin
      @(posedge c.clk);
      n++;
      if (v.bvalid === 1'b1 && !b_seen) begin
        b_seen = 1'b1;
        bresp  = v.bresp;
      end
      if (!b_seen && v.wvalid === 1'b1 && v.wready === 1'b1) begin
        beats++;
        if (v.wlast === 1'b1) wlast_seen = 1'b1;
      end
      if (v.bvalid === 1'b1 && v.bready === 1'b1) break;
      if (n > 100000) begin
        bsn_tb_log::error(name, "no B within 100000 cycles");
        break;
      end
    end
  endtask

  virtual task body();
    int unsigned tgt = 0;
    env.ini[INI].tim.valid_gap_pct   = 0;
    env.ini[INI].tim.valid_stall_pml = 0;
    env.ini[INI].drv.w_tim           = new();
    env.ini[INI].drv.w_tim.set_zero_wait();
    env.ini[INI].drv.w_tim.valid_gap_pct = 100;
    env.ini[INI].drv.w_tim.valid_gap_max = 17;
    env.ini[INI].tim.ready_pct           = 100;
    env.ini[INI].tim.ready_stall_pml     = 0;
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.set_zero_wait();
      env.tgt[t].knobs.lat_min = B_LAT;
      env.tgt[t].knobs.lat_max = B_LAT;
    end
    ras_clear();
    set_timeout(1'b1, 3, 3);
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      bsn_top_traffic_seq       s;
      bsn_axi_txn               t;
      bit                       ok;
      int unsigned              beats;
      bit                       wlast_seen;
      bit                 [1:0] bresp;
      int unsigned              n_wr0;
      tgt   = $urandom_range(cfg.num_tgt - 1);
      n_wr0 = env.tgt[tgt].drv.n_wr;
      make_one(INI, tgt, AXI_WR, 8'd7, s, t, ok);
      if (!ok) return;
      if (t.size != 3)
        bsn_tb_log::error(name, $sformatf("test error: %s is not AWSIZE 3", t.sprint()));
      t.exp_resp = RESP_SLVERR_C;
      t.tgt_skip = 1'b1;
      fork
        watch(beats, wlast_seen, bresp);
        s.send_one(t);
      join
      s.wait_done(t, 100000);
      if (!wlast_seen || beats != 8)
        bsn_tb_log::error(name, $sformatf(
                          "round %0d: BVALID (BRESP %0d) after %0d of 8 W beats, before WLAST: %s",
                          r,
                          bresp,
                          beats,
                          t.sprint()
                          ));
      else begin
        bsn_tb_log::info(name, $sformatf(
                         "round %0d: BVALID (BRESP %0d) after the WLAST handshake", r, bresp));
        n_ok_rounds++;
      end
      // The late B arrives and is dropped; the subordinate is then idle.
      env.wait_idle(100000, B_LAT + 100);
      if (env.tgt[tgt].drv.n_wr != n_wr0 + 1)
        bsn_tb_log::error(name, $sformatf(
                          "round %0d: the write reached target %0d %0d times",
                          r,
                          tgt,
                          env.tgt[tgt].drv.n_wr - n_wr0
                          ));
    end
  endtask

  virtual function void check();
    $display("MEASURE rsp_timeout_wlast %0d of %0d rounds with the B after WLAST", n_ok_rounds,
             ROUNDS);
  endfunction
endclass
