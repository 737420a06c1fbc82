// decerr_read: reads to unmapped addresses (single, short and split-length bursts) from every
// initiator, mixed with mapped reads of the same IDs: every unmapped read returns len + 1 beats
// of DECERR with RLAST on the last, in ID order with the mapped reads, and no request reaches a
// target (the target-side checks and the end-of-test memory comparison see to that). Then the
// decode-error log over APB: one unmapped read on a cleared log shows its address, ID,
// direction and initiator, and raises the enabled interrupt.
class bsn_test_decerr_read extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("decerr_read", env, 30);
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[$];
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].write_pct      = 10;
      seqs[i].unmapped_pct   = 40;
      seqs[i].proto.id_hi    = 3;
      seqs[i].proto.long_pct = 35;
      seqs[i].max_out        = 12;
    end
    run_seqs(seqs);
    env.wait_idle();
    check_id_regs();
    check_decerr_log(cfg.num_ini - 1, 1'b0);
    check_decerr_log(0, 1'b0);
  endtask
endclass
