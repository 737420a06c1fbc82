// byp_single: each single failed router in turn under random traffic (router document, node
// bypass and fault-aware routing). Edge-pair: every router position 0 to 3; server-mesh: the
// interior router 5 and the east-edge router 7 (+byp_node=<n> for one chosen position). For each
// position, every initiator runs random reads and writes while the map with that one router
// failed is written through FAULT_MAP (a change from the previous failed router, or from the
// empty map, applied through the fabric drain); then a round wholly under the map, in which every
// initiator, the bypassed tile's included, must complete its transactions. The last change,
// back to the empty map, is made under traffic too. Checked: the model (every data byte and
// response), the scoreboard (per-ID order), the router and NI flit checkers (every hop under the
// map in force: R(C, D, M), the layer VC rule, nothing toward the failed router but on the
// bypass port), FAULT_STATUS after each change.
class bsn_test_byp_single extends bsn_test_byp_base;
  int unsigned nodes[$];

  function new(bsn_top_env env);
    super.new("byp_single", env, 40);
  endfunction

  virtual function void configure();
    int unsigned n;
    if ($value$plusargs("byp_node=%d", n)) nodes.push_back(n);
    else if (cfg.num_nodes == 4) nodes = '{0, 1, 2, 3};
    else nodes = '{5, 7};
  endfunction

  virtual task body();
    foreach (nodes[k]) begin
      bsn_tb_log::info(name, $sformatf("router %0d fails", nodes[k]));
      round(txns, 1'b1, 16'(1) << nodes[k]);
      round_under_map(txns / 2);
    end
    round(txns, 1'b1, '0);
  endtask

  virtual function void check();
    check_bypass_seen(1'b1);
  endfunction
endclass
