// mcast_mixed: multicast among random unicast traffic. Every initiator runs random reads and
// writes to the memory targets mixed with multicast writes to every group, sharing its IDs (so
// each multicast B must come in AXI order among the initiator's other writes of its ID); in the
// second phase one destination answers SLVERR (every gathered B of a set with it must be SLVERR,
// the other copies still delivered); subordinates and invalidation ports apply backpressure; a
// group is reprogrammed between phases. The watchdog guards against a hang; the model checks
// every copy, every B and the memory; the router flit monitors' deliveries per node must equal
// the copies at AXI.
class bsn_test_mcast_mixed extends bsn_test_mcast_base;
  int unsigned n_slverr;  // gathered B of SLVERR in the second phase

  function new(bsn_top_env env);
    super.new("mcast_mixed", env, 60);
  endfunction

  virtual function void configure();
    mcast_setup();
    foreach (env.ini[i]) if (i % 2 == 0) env.ini[i].tim.set_heavy_backpressure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_max = 30;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  virtual task body();
    bsn_mcast_seq seqs[$];
    int unsigned  d;
    if (!have_inv_ports()) return;
    measure_period();
    foreach (env.inv[k]) begin
      env.inv[k].knobs.lat_max = 20;
      if (k % 2 == 1) env.inv[k].knobs.tim.set_heavy_backpressure();
    end
    d = cfg.inv_nodes[$urandom_range(cfg.inv_nodes.size()-1)];
    for (int unsigned g = 0; g < cfg.mcast_groups; g++) set_group(g, rand_mask());
    set_group(1, env.model.mcast.valid_mask());
    for (int unsigned ph = 0; ph < 2; ph++) begin
      seqs.delete();
      for (int unsigned i = 0; i < cfg.num_ini; i++) begin
        bsn_mcast_seq s = mcast_traffic(i, txns);
        s.mcast_pct   = 30;
        s.proto.id_hi = 3;
        s.max_out     = 8;
        s.write_pct   = 60;
        seqs.push_back(s);
      end
      run_mseqs(seqs);
      env.wait_idle();
      if (ph == 1)
        foreach (seqs[k])
        foreach (seqs[k].sent[j])
        if (env.model.mcast.in_window(
                seqs[k].sent[j].addr
            ) && seqs[k].sent[j].bresp == RESP_SLVERR_C)
          n_slverr++;
      set_group(2 % cfg.mcast_groups, rand_mask());
      // Destination d answers SLVERR from now on.
      env.set_inv_slverr(d);
    end
  endtask

  virtual function void check();
    env.model.mcast.report();
    mc.copy_report(name);
    if (env.model.mcast.n_done == 0) bsn_tb_log::error(name, "no multicast write completed");
    if (n_slverr == 0) bsn_tb_log::error(name, "no gathered B was SLVERR in the second phase");
  endfunction
endclass
