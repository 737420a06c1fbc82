// byp_ini: the failed router is an initiator's (edge-pair: the 32-bit asynchronous initiator's
// router 2, its NI then on router 0; server-mesh: initiator 7's router 9, its NI on router 5;
// +byp_node=<n> chooses another). Random traffic of every initiator with decode errors (10
// percent unmapped) and subordinates answering out of order (random order, latency up to 80
// cycles), the map written mid-run; a round under the map; the decode-error log checked for a
// read and a write of the bypassed initiator (when the failed tile has one); the map cleared
// under traffic. Checked as in byp_single; responses to the bypassed NI arrive on its bypass
// neighbour's bypass port. byp_tgt runs the same with a target's router failed.
class bsn_test_byp_ini extends bsn_test_byp_base;
  int unsigned node;

  function new(bsn_top_env env, string name = "byp_ini");
    super.new(name, env, 40);
  endfunction

  // The failed router unless +byp_node= names one, and whether its tile has the right NI.
  virtual function int unsigned default_node();
    return (cfg.num_nodes == 4) ? 2 : 9;
  endfunction

  virtual function bit node_ok(int unsigned n);
    return cfg.ini_index(n) >= 0;
  endfunction

  virtual function void configure();
    if (!$value$plusargs("byp_node=%d", node)) node = default_node();
    if (!node_ok(node)) bsn_tb_log::error(name, $sformatf("node %0d has no NI of this test", node));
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
    int i = cfg.ini_index(node);
    round(txns, 1'b1, 16'(1) << node);
    round_under_map(txns);
    if (i >= 0) begin
      check_decerr_log(i, 1'b0);
      check_decerr_log(i, 1'b1);
    end
    round(txns, 1'b1, '0);
  endtask

  virtual function void check();
    check_bypass_seen(1'b1);
  endfunction
endclass
