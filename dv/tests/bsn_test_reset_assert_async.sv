// reset_assert_async: every reset input asserted together at an arbitrary point between clock
// edges while writes are in flight and an AW is presented and not yet accepted (integration
// guide: every reset input is active low and may be asserted asynchronously; AMBA AXI4, reset:
// a manager drives its VALID outputs low during reset). Per round: random traffic, mostly
// writes, from every initiator; the subordinates hold every READY low for 300 to 600 cycles at a
// time so that the request network backs up into the initiator ports; once each observed
// initiator shows AWVALID without AWREADY at its clock edge, the harness asserts all resets
// rst_delay ps (random, 1 to 1,599) after the next noc_clk edge, while those AWs still wait.
// Every manager drops its VALIDs and READYs at the assertion of its reset input itself, before
// the next clock edge. Observed initiators: initiator 0 and, when it is synchronous, the first
// asynchronous initiator (its width and clock adapter). A round whose reset does not find an
// AW waiting at every observed initiator is an error. No checker may fire (the run stops on an
// assertion failure). After the release clean random traffic from every initiator completes
// against the model (memory outside the writes in flight keeps its value, no response from
// before the reset). Three rounds.
class bsn_test_reset_assert_async extends bsn_top_test;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned WAIT_CYCLES = 20000;  // noc_clk cycles to find every AW waiting
  int unsigned n_aw_waiting;
  protected bit phase_done;
  protected int unsigned obs[$];  // observed initiators
  protected bit aw_wait_now[];  // AWVALID and not AWREADY at the initiator's last clock edge
  protected bit aw_wait_rst[];  // aw_wait_now at the assertion of the initiator's reset input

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
    aw_wait_now = new[cfg.num_ini];
    aw_wait_rst = new[cfg.num_ini];
  endfunction

  // Per observed initiator: the AW state at each edge of its own clock, and that state at the
  // assertion of its reset input (which falls between edges, so the last edge's state is what
  // the port's checkers saw last before it).
  task watch(int unsigned i);
    bsn_axi_vif_t v = env.ini[i].drv.vif;
    fork
      forever begin
        @(posedge env.ini_cif[i].clk);
        aw_wait_now[i] = (v.awvalid === 1'b1) && (v.awready === 1'b0);
      end
      forever begin
        @(posedge env.ini_cif[i].rst_in);
        aw_wait_rst[i] = aw_wait_now[i];
      end
    join_none
  endtask

  function bit all_waiting();
    foreach (obs[k]) if (!aw_wait_now[obs[k]]) return 1'b0;
    return 1'b1;
  endfunction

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
      // Keep the subordinates stalling until every observed initiator has an AW waiting.
      c = 0;
      while (!all_waiting() && c < WAIT_CYCLES) begin
        foreach (env.tgt[t]) begin
          if (env.tgt[t].knobs.ready_hold == 0) begin
            env.tgt[t].knobs.ready_hold = $urandom_range(600, 300);
          end
        end
        noc_cycles(1);
        c++;
      end
      foreach (obs[k]) aw_wait_rst[obs[k]] = 1'b0;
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
