// rand_rw: random reads and writes from every initiator to every target, with backpressure on
// every channel: all burst kinds, lengths 1..256, narrow sizes, unaligned starts, random
// strobes, exclusive pairs, IDs from one to many per initiator (same-ID streams to several
// targets), random VALID gaps and READY levels with long stalls on both sides, subordinates
// with random latency, random response order across IDs and, on some targets, interleaved R.
class bsn_test_rand_rw extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("rand_rw", env, 40);
  endfunction

  virtual function void configure();
    foreach (env.ini[i]) if (i % 2 == 0) env.ini[i].tim.set_heavy_backpressure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min      = 0;
      env.tgt[t].knobs.lat_max      = 40;
      env.tgt[t].knobs.order        = SUB_ORDER_RANDOM;
      env.tgt[t].knobs.interleave_r = (t % 2 == 1);
      if (t % 2 == 0) env.tgt[t].knobs.tim.set_heavy_backpressure();
    end
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs [$];
    int unsigned        id_hi[5] = '{0, 1, 3, 15, 255};
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      int unsigned max_id = (1 << cfg.axi_id_w) - 1;
      seqs[i].proto.id_hi    = (id_hi[i%5] > max_id) ? max_id : id_hi[i%5];
      seqs[i].proto.excl_pct = 0;
      seqs[i].excl_pair_pct  = 3;
      seqs[i].write_pct      = 50;
      seqs[i].max_out        = 8 + 4 * (i % 4);
    end
    run_seqs(seqs);
  endtask
endclass
