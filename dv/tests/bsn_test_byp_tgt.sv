// byp_tgt: the failed router is a target's (edge-pair: the one target's router 3, its NI then on
// router 2; server-mesh: the memory target at node 2, its NI on router 3; +byp_node=<n> chooses
// another), with the traffic and checks of byp_ini. Requests reach the bypassed target NI on its
// bypass neighbour's bypass port and its responses start there.
class bsn_test_byp_tgt extends bsn_test_byp_ini;
  function new(bsn_top_env env);
    super.new(env, "byp_tgt");
  endfunction

  virtual function int unsigned default_node();
    return (cfg.num_nodes == 4) ? 3 : 2;
  endfunction

  virtual function bit node_ok(int unsigned n);
    return cfg.tgt_index(n) >= 0;
  endfunction
endclass
