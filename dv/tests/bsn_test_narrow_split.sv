// narrow_split: narrow transfers (every size up to the port width), bursts longer than the
// 16-beat packet limit (split into several packets and reassembled), unaligned starts, partial
// strobes, WRAP and FIXED narrow bursts, from every initiator (including the 32- and 64-bit
// ports behind upsizers and the 128-bit port behind the edge-pair downsizer) to every target.
class bsn_test_narrow_split extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("narrow_split", env, 30);
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[$];
    all_traffic(txns, seqs);
    foreach (seqs[i]) begin
      seqs[i].proto.narrow_pct       = 100;
      seqs[i].proto.long_pct         = 50;
      seqs[i].proto.single_pct       = 5;
      seqs[i].proto.unaligned_pct    = 70;
      seqs[i].proto.partial_strb_pct = 50;
      seqs[i].proto.incr_pct         = 70;
      seqs[i].proto.wrap_pct         = 15;
      seqs[i].proto.id_hi            = 3;
      seqs[i].write_pct              = 50;
      seqs[i].max_out                = 12;
    end
    run_seqs(seqs);
  endtask
endclass
