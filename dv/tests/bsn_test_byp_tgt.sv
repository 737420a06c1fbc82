// byp_tgt: the failed router is a target's (edge-pair: the one target's router 3, its NI then on
// router 2; server-mesh: the memory target at node 2, its NI on router 3; +byp_node=<n> chooses
// another). Random traffic of every initiator with decode errors (10 percent unmapped) and the
// subordinates answering out of order (random order, latency up to 80 cycles), the map written
// mid-run; a round under the map; the map cleared under traffic. Requests reach the bypassed
// target NI on its bypass neighbour's bypass port and its responses start there. Checked as in
// byp_single.
class bsn_test_byp_tgt extends bsn_test_byp_base;
  int unsigned node;

  function new(bsn_top_env env);
    super.new("byp_tgt", env, 40);
  endfunction

  virtual function void configure();
    if (!$value$plusargs("byp_node=%d", node)) node = (cfg.num_nodes == 4) ? 3 : 2;
    if (cfg.tgt_index(node) < 0)
      bsn_tb_log::error(name, $sformatf("node %0d has no target NI", node));
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 80;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  virtual function void tune(ref bsn_top_traffic_seq seqs[$]);
    foreach (seqs[i]) seqs[i].unmapped_pct = 10;
  endfunction

  virtual task body();
    round(txns, 1'b1, 16'(1) << node);
    round_under_map(txns);
    round(txns, 1'b1, '0);
  endtask

  virtual function void check();
    check_bypass_seen(1'b1);
  endfunction
endclass
