// rsp_timeout_backlog: reorder-buffer slots that expire while their requests still wait in the
// backed-up request network (error-protection specification, response timeout: the counter is
// cleared at the reservation and counts while the slot waits; the timeout is between BOUND x
// (PRESCALE + 1) and (BOUND + 1) x (PRESCALE + 1) cycles after the reservation; a late response
// up to 15 reuses of its slot old is told apart and dropped). Initiator 0, RAS_TO PRESCALE 3,
// BOUND 3, TO_EN. Six rounds; in each the subordinate holds every READY low for 40 to 340 cycles
// at a time (short open gaps between holds) during the round's first 300 cycles, so the request
// network backs up into the initiator NI, and 24 single-beat reads (with +backlog_rw=1 reads
// and writes alternating, the writes' W beats sent with gaps of 1 to 17 cycles) of IDs 0 to 3
// to distinct 64-byte lines of the initiator's own pages are issued at once. Expected: all 144
// complete in ID order (scoreboard), each with SLVERR or, where its response came in time, OKAY
// with the model's data (a late response taken for a later transaction shows as wrong data or
// order); each request reaches the target exactly once (counted at the target port by address);
// no checker fires. The target side of the model is off (a request reaches its target after its
// slot expired); writes are judged by the end-of-test memory comparison.
class bsn_test_rsp_timeout_backlog extends bsn_test_ras_base;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned PER_ROUND = 24;
  localparam int unsigned INI = 0;
  localparam int unsigned STALL_SPAN = 300;
  bit           rw;
  int unsigned  n_done;
  int unsigned  n_slverr;
  int unsigned  n_okay;
  int unsigned  tgt_hits [tb_addr_t];  // address handshakes at the target port per address
  protected bit watching;

  function new(bsn_top_env env);
    super.new("rsp_timeout_backlog", env, 1);
    if (!$value$plusargs("backlog_rw=%d", rw)) rw = 1'b0;
  endfunction

  virtual function void configure();
    foreach (env.tgt[t]) env.tgt[t].mon.listeners.delete();
    env.wd.max_cycles = 4000000;
  endfunction

  // Count every AR and AW handshake at target port tgt by address.
  task watch_tgt(int unsigned tgt);
    bsn_axi_vif_t v = env.tgt[tgt].drv.vif;
    bsn_clk_vif_t c = env.tgt[tgt].drv.cif;
    while (watching) begin
      @(posedge c.clk);
      if (v.arvalid === 1'b1 && v.arready === 1'b1)
        tgt_hits[v.araddr] = (tgt_hits.exists(v.araddr) ? tgt_hits[v.araddr] : 0) + 1;
      if (v.awvalid === 1'b1 && v.awready === 1'b1)
        tgt_hits[v.awaddr] = (tgt_hits.exists(v.awaddr) ? tgt_hits[v.awaddr] : 0) + 1;
    end
  endtask

  // Holds of every READY of target tgt over the first STALL_SPAN cycles of a round.
  task stall_tgt(int unsigned tgt);
    int unsigned c = 0;
    while (c < STALL_SPAN) begin
      int unsigned h = $urandom_range(340, 40);
      int unsigned g = $urandom_range(8, 1);
      env.tgt[tgt].knobs.ready_hold = h;
      noc_cycles(h + g);
      c += h + g;
    end
  endtask

  virtual task body();
    tb_addr_t   used[tb_addr_t];
    bsn_axi_txn all [        $];
    ras_clear();
    set_timeout(1'b1, 3, 3);
    env.ini[INI].tim.ready_pct       = 100;
    env.ini[INI].tim.ready_stall_pml = 0;
    env.ini[INI].tim.valid_stall_pml = 0;
    env.ini[INI].tim.valid_gap_pct   = 0;
    if (rw) begin
      env.ini[INI].drv.w_tim = new();
      env.ini[INI].drv.w_tim.set_zero_wait();
      env.ini[INI].drv.w_tim.valid_gap_pct = 100;
      env.ini[INI].drv.w_tim.valid_gap_max = 17;
    end
    foreach (env.tgt[t]) env.tgt[t].knobs.set_zero_wait();
    watching = 1'b1;
    fork
      watch_tgt(0);
    join_none
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      bsn_axi_txn round[$];
      fork
        stall_tgt(0);
      join_none
      for (int unsigned k = 0; k < PER_ROUND; k++) begin
        bsn_top_traffic_seq s;
        bsn_axi_txn         t;
        bit                 ok;
        tb_addr_t           a;
        axi_dir_e           dir = (rw && k % 2 == 1) ? AXI_WR : AXI_RD;
        do
        a = env.model.own_page(INI, 0) + tb_addr_t'($urandom_range(63) * 64);
        while (used.exists(
            a
        ));
        used[a] = a;
        s = env.traffic(INI, 0);
        s.tgts = '{0};
        t = s.directed(dir, a, 8'd0, 3'(bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(INI))), 1'b0,
                       8'(k % 4));
        s.place(t, ok, 1'b1);
        if (!ok) begin
          bsn_tb_log::error(name, $sformatf("could not admit %s", t.sprint()));
          continue;
        end
        t.exp_resp    = RESP_SLVERR_C;
        t.exp_or_okay = 1'b1;
        if (dir == AXI_WR) t.tgt_skip = 1'b1;
        s.send_one(t);
        round.push_back(t);
        all.push_back(t);
      end
      foreach (round[k]) begin
        while (round[k].t_done == 0) noc_cycles(1);
      end
      env.wait_idle(200000, 100);
      bsn_tb_log::info(name, $sformatf("round %0d: %0d transactions complete", r, round.size()));
    end
    watching = 1'b0;
    foreach (all[k]) begin
      bit          [1:0] resp = (all[k].dir == AXI_WR) ? all[k].bresp : all[k].rresp[0];
      int unsigned       h = tgt_hits.exists(all[k].addr) ? tgt_hits[all[k].addr] : 0;
      n_done++;
      if (resp == RESP_SLVERR_C) n_slverr++;
      else if (resp == RESP_OKAY_C) n_okay++;
      if (h != 1)
        bsn_tb_log::error(name, $sformatf("%s reached the target %0d times", all[k].sprint(), h));
    end
    foreach (tgt_hits[a])
      if (!used.exists(a))
        bsn_tb_log::error(name, $sformatf("the target saw a request at %010h, never sent", a));
  endtask

  virtual function void check();
    $display("MEASURE rsp_timeout_backlog %0d transactions (%s): %0d SLVERR, %0d OKAY", n_done,
             rw ? "reads and writes" : "reads", n_slverr, n_okay);
    if (n_done != ROUNDS * PER_ROUND)
      bsn_tb_log::error(name, $sformatf("%0d of %0d transactions ran", n_done, ROUNDS * PER_ROUND));
  endfunction
endclass
