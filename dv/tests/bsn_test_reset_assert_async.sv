// reset_assert_async: every reset input asserted together at an arbitrary point between clock
// edges while writes are in flight and an AW is presented and not yet accepted (integration
// guide: every reset input is active low and may be asserted asynchronously; AMBA AXI4, reset:
// a manager drives its VALID outputs low during reset). Per round: random traffic, mostly
// writes, from every initiator for 300 to 1,500 cycles; then every subordinate holds all its
// READYs low until after the reset, and each observed initiator (initiator 0 and, when it is
// synchronous, the first asynchronous initiator) sends single-beat writes to free lines of its
// own pages, one per cycle while its AW is accepted. Nothing past the subordinates moves, so
// the AW path fills by construction: it holds at most ROB_ENTRIES requests past the NI
// (reorder space), the NI's two-entry AW input buffer and the adapter's AW path (crossing FIFO
// of 8 and its output register, converter registers and four-entry conversion FIFO); the
// writes sent are capped above that sum. Once each observed initiator has shown AWVALID without
// AWREADY at STABLE_EDGES consecutive edges of its clock since the stall began, the harness
// asserts all resets rst_delay ps (random, 1 to 1,599) after the next noc_clk edge. Every
// manager drops its VALIDs and READYs at the assertion of its reset input itself. A reset that
// finds no AW waiting at an observed initiator is an error. No checker may fire (the run stops
// on an assertion failure). After the release clean random traffic from every initiator
// completes against the model (memory outside the writes in flight keeps its value, no
// response from before the reset). Three rounds.
class bsn_test_reset_assert_async extends bsn_top_test;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned WAIT_CYCLES = 20000;  // noc_clk cycles to find every AW waiting
  // Consecutive edges of an initiator's clock with its AW waiting before the reset is asserted
  // (a crossing FIFO's full flag may be low for a few cycles while its pointers synchronize).
  localparam int unsigned STABLE_EDGES = 64;
  // AW entries of one initiator's path before the reorder space (initiator NI document: AW
  // input buffer 2; adapter document: crossing FIFO 8 and its output register, converter
  // registers and conversion FIFO of 4, counted as 8), plus a margin of 16.
  localparam int unsigned AW_PATH_ENTRIES = 2 + 8 + 1 + 8 + 16;
  // Longer than the wait and the reset assertion: the subordinates' READYs stay low until the
  // test clears the hold after the reset.
  localparam int unsigned HOLD_CYCLES = WAIT_CYCLES + 20000;
  int unsigned n_aw_waiting;
  protected bit phase_done;
  protected int unsigned obs[$];  // observed initiators
  protected bit aw_wait_now[];  // AWVALID and not AWREADY at the initiator's last clock edge
  protected bit aw_wait_rst[];  // aw_wait_now at the assertion of the initiator's reset input
  protected int unsigned aw_wait_edges[];  // consecutive clock edges with aw_wait_now
  protected int unsigned fill_sent[];  // writes sent by fill() in this round
  protected bit fill_stop;

  function new(bsn_top_env env);
    super.new("reset_assert_async", env, 20);
  endfunction

  virtual function void configure();
    env.wd.max_cycles = 4000000;
    foreach (env.ini[i]) env.ini[i].drv.valid_low_at_rst_in = 1'b1;
    obs.push_back(0);
    if (cfg.ini_sync(0)) begin
      for (int unsigned i = 1; i < cfg.num_ini; i++) begin
        if (!cfg.ini_sync(i)) begin
          obs.push_back(i);
          break;
        end
      end
    end
    aw_wait_now   = new[cfg.num_ini];
    aw_wait_rst   = new[cfg.num_ini];
    aw_wait_edges = new[cfg.num_ini];
    fill_sent     = new[cfg.num_ini];
  endfunction

  // Per observed initiator: the AW state at each edge of its own clock, and that state at the
  // assertion of its reset input (which falls between edges, so the last edge's state is what
  // the port's checkers saw last before it).
  task watch(int unsigned i);
    bsn_axi_vif_t v = env.ini[i].drv.vif;
    fork
      forever begin
        @(posedge env.ini_cif[i].clk);
        aw_wait_now[i]   = (v.awvalid === 1'b1) && (v.awready === 1'b0);
        aw_wait_edges[i] = aw_wait_now[i] ? aw_wait_edges[i] + 1 : 0;
      end
      forever begin
        @(posedge env.ini_cif[i].rst_in);
        aw_wait_rst[i] = aw_wait_now[i];
      end
    join_none
  endtask

  function bit all_waiting();
    foreach (obs[k]) if (aw_wait_edges[obs[k]] < STABLE_EDGES) return 1'b0;
    return 1'b1;
  endfunction

  // Single-beat full-width writes of initiator i through s's agent, one per noc_clk cycle while
  // its AW is not waiting, each to a line of its own pages that the model admits at once (a
  // line in use is skipped, so no write waits for another), until fill_stop or the cap
  // (reorder space plus the AW path's entries).
  task fill(int unsigned i, bsn_top_traffic_seq s);
    int unsigned cap = cfg.rob_entries + AW_PATH_ENTRIES;
    int unsigned size = bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(i));
    int unsigned id_max = (1 << cfg.axi_id_w) - 1;
    int unsigned k = 0;
    if (id_max > 7) id_max = 7;
    fill_sent[i] = 0;
    while (!fill_stop && fill_sent[i] < cap && k < 64 * cap) begin
      if (!aw_wait_now[i]) begin
        int unsigned tgt = k % cfg.num_tgt;
        int          key = int'(i * 64 + tgt);
        int unsigned np = env.model.own_pages.exists(key) ? env.model.own_pages[key].size() : 0;
        tb_addr_t    a;
        bsn_axi_txn  t;
        k++;
        if (np == 0) continue;
        a = env.model.own_pages[key][((k-1)/cfg.num_tgt)%np];
        a = a + tb_addr_t'(((k - 1) / (cfg.num_tgt * np)) % 64) * 64;
        t = s.directed(AXI_WR, a, 8'd0, 3'(size), 1'b0, 8'($urandom_range(id_max)));
        if (env.model.try_reserve(t)) begin
          s.send_one(t);
          fill_sent[i]++;
        end else env.model.clear_intent(t);
      end
      noc_cycles(1);
    end
  endtask

  virtual task body();
    foreach (obs[k]) watch(obs[k]);
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      bsn_top_traffic_seq seqs[$];
      int unsigned        c;
      bit                 hit;
      all_traffic(1000, seqs);
      foreach (seqs[i]) begin
        seqs[i].write_pct   = 80;
        seqs[i].proto.id_hi = 7;
        seqs[i].max_out     = 12;
        seqs[i].gap_max     = 0;
      end
      phase_done = 0;
      fork
        begin
          run_seqs(seqs);
          phase_done = 1;
        end
      join_none
      noc_cycles($urandom_range(1500, 300));
      // Stall every subordinate and fill the observed initiators' AW paths.
      foreach (env.tgt[t]) env.tgt[t].knobs.ready_hold = HOLD_CYCLES;
      // Count the waiting edges from the stall on: a wait from before may still be released by
      // what the network drains in its first cycles.
      foreach (obs[k]) aw_wait_edges[obs[k]] = 0;
      fill_stop = 0;
      foreach (obs[k]) begin
        automatic int unsigned i = obs[k];
        fork
          fill(i, seqs[i]);
        join_none
      end
      c = 0;
      while (!all_waiting() && c < WAIT_CYCLES) begin
        noc_cycles(1);
        c++;
      end
      fill_stop = 1;
      foreach (obs[k]) aw_wait_rst[obs[k]] = 1'b0;
      foreach (obs[k]) begin
        bsn_tb_log::info(name, $sformatf(
                         "round %0d: initiator %0d: %0d writes sent to fill, AW waiting %0d edges",
                         r,
                         obs[k],
                         fill_sent[obs[k]],
                         aw_wait_edges[obs[k]]
                         ));
      end
      bsn_tb_log::info(name, $sformatf(
                       "round %0d: AWs waiting after %0d cycles, %0d transactions in flight",
                       r,
                       c,
                       env.model.outstanding()
                       ));
      env.ctl_vif.rst_delay = $urandom_range(1599, 1);
      foreach (seqs[i]) seqs[i].stop = 1;
      env.reset_all();
      hit = 1'b1;
      foreach (obs[k]) begin
        if (!aw_wait_rst[obs[k]]) begin
          hit = 1'b0;
          bsn_tb_log::error(
              name, $sformatf(
              "round %0d: initiator %0d had no AW waiting at its reset assertion", r, obs[k]));
        end
      end
      if (hit) n_aw_waiting++;
      foreach (env.tgt[t]) env.tgt[t].knobs.ready_hold = 0;
      while (!phase_done) noc_cycles(1);
      bsn_tb_log::info(name, $sformatf(
                       "round %0d: reset %0d ps after a noc_clk edge, %0d writes resynchronized",
                       r,
                       env.ctl_vif.rst_delay,
                       env.model.n_resync
                       ));
      all_traffic(txns, seqs);
      foreach (seqs[i]) seqs[i].proto.id_hi = 7;
      run_seqs(seqs);
      env.wait_idle();
    end
  endtask

  virtual function void check();
    string s = "";
    foreach (obs[k]) s = {s, $sformatf(" %0d", obs[k])};
    $display("MEASURE reset_assert_async %0d of %0d resets with an AW waiting at initiators%s",
             n_aw_waiting, ROUNDS, s);
  endfunction
endclass
