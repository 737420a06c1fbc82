// interleaved_r: the subordinates interleave the R beats of different read IDs beat by beat and
// answer in random order across IDs; multi-beat and split reads with many IDs from every
// initiator. The target NI must cut its response packets where the R ID changes and the reorder
// buffer must reassemble each burst, with one RLAST, in ID order.
class bsn_test_interleaved_r extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("interleaved_r", env, 30);
  endfunction

  virtual function void configure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.interleave_r = 1'b1;
      env.tgt[t].knobs.order        = SUB_ORDER_RANDOM;
      env.tgt[t].knobs.lat_min      = 0;
      env.tgt[t].knobs.lat_max      = 30;
    end
  endfunction

  // The scenario must have happened: R beats of different IDs interleaved at the targets.
  virtual function void check();
    int unsigned n = 0;
    foreach (env.tgt[t]) n += env.tgt[t].drv.n_interleaved;
    bsn_tb_log::info(name, $sformatf("%0d R beats switched between bursts at the targets", n));
    if (n == 0) bsn_tb_log::error(name, "no R interleaving happened at any target");
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[$];
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].write_pct        = 20;
      seqs[i].proto.id_hi      = 15;
      seqs[i].proto.long_pct   = 40;
      seqs[i].proto.single_pct = 5;
      seqs[i].max_out          = 16;
    end
    run_seqs(seqs);
  endtask
endclass
