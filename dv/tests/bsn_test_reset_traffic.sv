// reset_traffic: every domain is reset together while random traffic is in flight; afterwards
// clean random traffic runs again and must be fully correct. Across the reset, every memory byte
// outside the writes that were in flight must keep its value (end-of-test memory comparison),
// no response may appear for a request from before the reset, and every port must come out of
// reset idle.
class bsn_test_reset_traffic extends bsn_top_test;
  protected bit phase1_done;

  function new(bsn_top_env env);
    super.new("reset_traffic", env, 30);
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[$];
    all_traffic(1000, seqs);
    foreach (seqs[i]) begin
      seqs[i].proto.id_hi = 7;
      seqs[i].max_out     = 12;
    end
    phase1_done = 0;
    fork
      begin
        run_seqs(seqs);
        phase1_done = 1;
      end
    join_none
    noc_cycles($urandom_range(6000, 3000));
    bsn_tb_log::info(name, $sformatf(
                     "reset with %0d transactions in flight", env.model.outstanding()));
    foreach (seqs[i]) seqs[i].stop = 1;
    noc_cycles(1);
    env.reset_all();
    while (!phase1_done) noc_cycles(1);
    bsn_tb_log::info(name, $sformatf(
                     "reset done, %0d interrupted writes resynchronized", env.model.n_resync));
    all_traffic(txns, seqs);
    foreach (seqs[i]) seqs[i].proto.id_hi = 7;
    run_seqs(seqs);
  endtask
endclass
