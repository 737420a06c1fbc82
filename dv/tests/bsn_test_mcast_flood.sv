// mcast_flood: multicast writes while the response network is flooded. Every initiator runs
// full-width read bursts (most of them longer than the 16-beat packet limit, so each is split
// into several response packets) to every memory target, with zero-wait subordinates and
// initiators that take R beats at once, mixed with multicast writes to every group (group 1:
// every invalidation node), sharing its IDs; the invalidation ports answer with random latency.
// Every gathered B travels the flooded response network. The watchdog is on (a hang fails the
// test); the model checks every copy (none lost, none duplicated), every B and every read byte;
// the router flit monitors' deliveries per node must equal the copies at AXI.
class bsn_test_mcast_flood extends bsn_test_mcast_base;
  function new(bsn_top_env env);
    super.new("mcast_flood", env, 40);
  endfunction

  virtual function void configure();
    mcast_setup();
    env.set_all_timing_zero_wait();
  endfunction

  virtual task body();
    bsn_mcast_seq seqs[$];
    if (!have_inv_ports()) return;
    measure_period();
    foreach (env.inv[k]) env.inv[k].knobs.lat_max = 12;
    for (int unsigned g = 0; g < cfg.mcast_groups; g++) set_group(g, rand_mask());
    set_group(1, env.model.mcast.valid_mask());
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_mcast_seq s = mcast_traffic(i, txns);
      s.mcast_pct        = 25;
      s.write_pct        = 0;
      s.own_read_pct     = 0;
      s.max_out          = 16;
      s.gap_max          = 0;
      s.proto.long_pct   = 60;
      s.proto.single_pct = 0;
      s.proto.narrow_pct = 0;
      s.proto.incr_pct   = 100;
      s.proto.wrap_pct   = 0;
      seqs.push_back(s);
    end
    run_mseqs(seqs);
  endtask

  virtual function void check();
    env.model.mcast.report();
    mc.copy_report(name);
    $display("MEASURE mcast_flood %0d R beats beside %0d multicast writes", env.sb.n_r_beats,
             env.model.mcast.n_done);
    if (env.model.mcast.n_done == 0) bsn_tb_log::error(name, "no multicast write completed");
  endfunction
endclass
