// decerr_write: writes to unmapped addresses while their W beats are still arriving (VALID gaps
// on W), mixed with mapped writes and reads of the same IDs, from every initiator: all W beats
// of an unmapped write are accepted, then one B with DECERR in ID order; nothing reaches a
// target. Then, on initiator 1 (the edge-pair port behind the downsizer), full-length writes
// (4 KB there) with slow W beats, unmapped and mapped in turn with one ID, and the
// decode-error log of one unmapped write from that port.
class bsn_test_decerr_write extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("decerr_write", env, 30);
  endfunction

  virtual function void configure();
    foreach (env.ini[i]) begin
      env.ini[i].tim.valid_gap_pct   = 50;
      env.ini[i].tim.valid_gap_max   = 6;
      env.ini[i].tim.valid_stall_pml = 10;
    end
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[$];
    bsn_top_traffic_seq s;
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].write_pct      = 80;
      seqs[i].unmapped_pct   = 40;
      seqs[i].proto.id_hi    = 3;
      seqs[i].proto.long_pct = 35;
      seqs[i].max_out        = 12;
    end
    run_seqs(seqs);
    if (cfg.num_ini < 2) return;
    // Full-size bursts on initiator 1, same ID, every second one unmapped.
    s                            = env.traffic(1, 0);
    s.proto.incr_pct             = 100;
    s.proto.narrow_pct           = 0;
    s.proto.single_pct           = 0;
    s.proto.long_pct             = 100;
    s.proto.unaligned_pct        = 0;
    s.proto.id_lo                = 2;
    s.proto.id_hi                = 2;
    env.ini[1].tim.valid_gap_pct = 60;
    env.ini[1].tim.valid_gap_max = 8;
    for (int unsigned k = 0; k < 4; k++) begin
      bsn_axi_txn t = s.make(AXI_WR);
      bit         ok;
      s.unmapped_pct = (k % 2 == 0) ? 100 : 0;
      s.wait_room();
      s.place(t, ok);
      if (ok) s.send_one(t);
    end
    env.wait_idle();
    check_decerr_log(1, 1'b1);
  endtask
endclass
