// hdr_timeout: a header parity error on a request (error-protection specification, header
// protection and response timeout). With the response timeout on (a short prescaler and bound),
// the injection register flips hpar of the next request header of one initiator NI; one
// directed read (then, in a second case, one directed write) from that initiator to a random
// target follows. Expected: the header error is logged first at the initiator's router, input
// port L (HDR_RTR); every router on the XY path counts it (the route rewrite keeps the bad
// parity) and the target NI counts it once (HDR_TGT) and sinks the packet: the subordinate sees
// no request and no byte is written. The transaction completes at the initiator with SLVERR by
// the timeout, between BOUND x (PRESCALE + 1) and (BOUND + 1) x (PRESCALE + 1) noc_clk cycles
// after its reservation (plus the port's crossing), and one TIMEOUT is counted; IRQ_STATUS
// HPAR and TIMEOUT are set and clear by W1C. The fabric keeps running: random traffic from
// every initiator after each case completes against the model.
class bsn_test_hdr_timeout extends bsn_test_ras_base;
  localparam int unsigned PRESCALE = 31;
  localparam int unsigned BOUND = 6;
  // Cycles allowed between the NI's expiry and the initiator port's handshake, and between the
  // port's address handshake and the reservation (clock crossing and adapter stages).
  localparam int unsigned PORT_SLACK = 60;

  function new(bsn_top_env env);
    super.new("hdr_timeout", env, 12);
  endfunction

  task one_case(int unsigned ini, int unsigned tgt, bit is_write);
    bsn_top_traffic_seq s;
    bsn_axi_txn t;
    bit ok;
    longint cyc;
    int unsigned exp[NUM_KINDS] = '{default: 0};
    int unsigned ini_node = cfg.ini_nodes[ini];
    int unsigned tgt_node = cfg.tgt_nodes[tgt];
    int unsigned n_tgt_rd = env.model.n_tgt_rd;
    int unsigned n_tgt_wr = env.model.n_tgt_wr;
    int unsigned lo = BOUND * (PRESCALE + 1);
    int unsigned hi = (BOUND + 1) * (PRESCALE + 1) + PORT_SLACK;
    string what = $sformatf(
        "hpar error on a %s, initiator %0d, target %0d", is_write ? "write" : "read", ini, tgt
    );
    ras_clear();
    set_timeout(1'b1, PRESCALE, BOUND);
    make_one(ini, tgt, is_write ? AXI_WR : AXI_RD, 8'($urandom_range(3)), s, t, ok);
    if (!ok) return;
    expect_local_slverr(t);
    inj_arm(ini_node, INJ_HPAR, 0);
    send_wait(s, t, cyc);
    env.wait_idle(400000, 20);
    inj_check_done(what);
    if (t.t_done == 0)
      bsn_tb_log::error(name, $sformatf("%s: %s never completed", what, t.sprint()));
    else if (cyc < lo || cyc > hi)
      bsn_tb_log::error(name, $sformatf(
                        "%s: completed %0d cycles after its address handshake, expected %0d..%0d",
                        what,
                        cyc,
                        lo,
                        hi
                        ));
    else bsn_tb_log::info(name, $sformatf("%s: SLVERR after %0d cycles", what, cyc));
    if (env.model.n_tgt_rd != n_tgt_rd || env.model.n_tgt_wr != n_tgt_wr)
      bsn_tb_log::error(name, $sformatf("%s: the request reached the subordinate", what));
    check_log(what, KIND_HDR_RTR, ini_node, 0);
    exp[KIND_HDR_RTR] = xy_routers(ini_node, tgt_node);
    exp[KIND_HDR_TGT] = 1;
    exp[KIND_TIMEOUT] = 1;
    check_counts(what, exp);
    check_irq(what,
              (32'(1) << bsn_regs_pkg::IRQ_STATUS_HPAR_LSB) |
              (32'(1) << bsn_regs_pkg::IRQ_STATUS_TIMEOUT_LSB));
    // The fabric keeps running: traffic from every initiator, the timeout off.
    set_timeout(1'b0, PRESCALE, BOUND);
    begin
      bsn_top_traffic_seq seqs[$];
      all_traffic(txns, seqs);
      foreach (seqs[i]) seqs[i].proto.excl_pct = 0;
      run_seqs(seqs);
      env.wait_idle();
    end
  endtask

  virtual task body();
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      int unsigned tgt;
      if (!ini_selected(i)) continue;
      tgt = $urandom_range(cfg.num_tgt - 1);
      one_case(i, tgt, 1'b0);
      one_case(i, tgt, 1'b1);
    end
  endtask
endclass
