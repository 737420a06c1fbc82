// reset_assert_async: every reset input asserted together at an arbitrary point between clock
// edges while writes are in flight and an AW is presented and not yet accepted (integration
// guide: every reset input is active low and may be asserted asynchronously; AMBA AXI4, reset:
// a manager drives its VALID outputs low during reset). Per round: random traffic, mostly
// writes, from every initiator; the subordinates hold every READY low for 300 to 600 cycles so
// that the request network backs up into the initiator ports; once an initiator shows AWVALID
// without AWREADY, the harness asserts all resets rst_delay ps (random, 1 to 1,599) after the
// next noc_clk edge, while that AW is still waiting; each manager drops its VALIDs at its first
// edge in reset. No checker may fire (the run stops on an assertion failure). After the release
// clean random traffic from every initiator completes against the model (memory outside the
// writes in flight keeps its value, no response from before the reset). Three rounds.
class bsn_test_reset_assert_async extends bsn_top_test;
  localparam int unsigned ROUNDS = 3;
  int unsigned  n_aw_waiting;
  protected bit phase_done;

  function new(bsn_top_env env);
    super.new("reset_assert_async", env, 20);
  endfunction

  virtual function void configure();
    env.wd.max_cycles = 4000000;
  endfunction

  // An initiator port with AWVALID high and AWREADY low at its clock edge; -1: none seen within
  // max_cycles noc_clk cycles.
  task wait_aw_waiting(int unsigned max_cycles, output int ini);
    ini = -1;
    for (int unsigned c = 0; c < max_cycles && ini < 0; c++) begin
      @(posedge env.noc_cif.clk);
      foreach (env.ini[i]) begin
        bsn_axi_vif_t v = env.ini[i].drv.vif;
        if (v.awvalid === 1'b1 && v.awready === 1'b0) begin
          ini = i;
          break;
        end
      end
    end
  endtask

  virtual task body();
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      bsn_top_traffic_seq seqs[$];
      int                 ini;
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
      foreach (env.tgt[t]) env.tgt[t].knobs.ready_hold = $urandom_range(600, 300);
      wait_aw_waiting(2000, ini);
      if (ini < 0) bsn_tb_log::error(name, $sformatf("round %0d: no AW waiting for AWREADY", r));
      else begin
        n_aw_waiting++;
        bsn_tb_log::info(name, $sformatf(
                         "round %0d: initiator %0d AW waiting, %0d transactions in flight",
                         r,
                         ini,
                         env.model.outstanding()
                         ));
      end
      env.ctl_vif.rst_delay = $urandom_range(1599, 1);
      foreach (seqs[i]) seqs[i].stop = 1;
      env.reset_all();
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
    $display("MEASURE reset_assert_async %0d of %0d resets with an AW waiting", n_aw_waiting,
             ROUNDS);
  endfunction
endclass
