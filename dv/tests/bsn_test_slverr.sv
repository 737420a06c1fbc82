// slverr: subordinates answer SLVERR on chosen 4 KB pages (two per target); reads and writes
// from every initiator hit them often (single, long and split bursts): every beat of such a read
// returns SLVERR and every such write one B with SLVERR (merged over split parts), in ID order
// with the OKAY traffic around them; SLVERR pages are never written.
class bsn_test_slverr extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("slverr", env, 30);
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs [$];
    tb_addr_t           pages[$];
    env.add_err_pages(2 * cfg.num_tgt, pages);
    foreach (pages[k]) bsn_tb_log::info(name, $sformatf("SLVERR page %010h", pages[k]));
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].err_pct        = 35;
      seqs[i].write_pct      = 50;
      seqs[i].proto.id_hi    = 3;
      seqs[i].proto.long_pct = 35;
      seqs[i].max_out        = 12;
    end
    run_seqs(seqs);
  endtask
endclass
