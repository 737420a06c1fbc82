// bsn_test_mcast_base: base of the multicast tests (multicast specification).
// Function: the shared helpers of bsn_mcast_ctl (window set-up in the model, group programming
// with the PENDING poll, error-log and interrupt checks, copy counts) as test methods, the
// noc_clk period, and parallel runs of multicast sequences. Needs the invalidation ports (the
// harness connects them); a top without them fails with "cannot run".
// Handshakes: APB through the APB agent; AXI through the initiator agents.
virtual class bsn_test_mcast_base extends bsn_top_test;
  longint       period;
  bsn_mcast_ctl mc;

  function new(string name, bsn_top_env env, int unsigned default_txns);
    super.new(name, env, default_txns);
    mc = new(name, env);
  endfunction

  // Called from configure(): the window must be known before the address pools are built.
  function void mcast_setup();
    mc.setup();
  endfunction

  function bit have_inv_ports();
    return mc.have_inv_ports();
  endfunction

  task measure_period();
    longint t0;
    @(posedge env.noc_cif.clk);
    t0 = $time;
    @(posedge env.noc_cif.clk);
    period = $time - t0;
  endtask

  task set_group(int unsigned g, bit [63:0] mask);
    mc.set_group(g, mask);
  endtask

  task read_group(int unsigned g, output bit [63:0] mask);
    mc.read_group(g, mask);
  endtask

  function bsn_mcast_seq mcast_traffic(int unsigned i, int unsigned n);
    return mc.traffic(i, n);
  endfunction

  function bit [63:0] rand_mask();
    return mc.rand_mask();
  endfunction

  task run_mseqs(bsn_mcast_seq seqs[$]);
    bsn_top_traffic_seq b[$];
    foreach (seqs[k]) b.push_back(seqs[k]);
    run_seqs(b);
  endtask

  // One multicast write of initiator i to group g, sent and waited for; returns it.
  task mcast_one(int unsigned i, int unsigned g, output bsn_axi_txn t);
    bsn_mcast_seq s = mcast_traffic(i, 0);
    bit           ok;
    t = s.make_mcast(g);
    mc.send_wait(i, t, ok);
    if (!ok) t = null;
  endtask
endclass
