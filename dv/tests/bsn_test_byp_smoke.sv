// byp_smoke: bring-up check of node bypass on the common sequence of the node-bypass tests
// (bsn_test_byp_base: every map write announced to the routing model of the flit checkers,
// FAULT_STATUS polled until the map is applied). For every router of the configuration in turn,
// the map with that router's bit is applied on an idle fabric, then every initiator runs random
// reads and writes (half writes) wholly under it, the bypassed tile's included; the model checks
// every transaction (node bypass changes no AXI result), the checkers every hop under the map.
// It also checks one refusal first: a two-bit map returns PSLVERR, leaves FAULT_MAP unchanged
// and sets REFUSED (cleared again). At the end the empty map is applied and a last round runs.
class bsn_test_byp_smoke extends bsn_test_byp_base;
  function new(bsn_top_env env);
    super.new("byp_smoke", env, 12);
  endfunction

  virtual function void configure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 20;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  virtual function void tune(ref bsn_top_traffic_seq seqs[$]);
    foreach (seqs[i]) seqs[i].write_pct = 50;
  endfunction

  virtual task body();
    expect_refused(32'h3, "two routers");
    for (int unsigned n = 0; n <= cfg.num_nodes; n++) begin
      bit [MAP_W-1:0] map = (n < cfg.num_nodes) ? (MAP_W'(1) << n) : '0;
      change_map(map);
      bsn_tb_log::info(name, $sformatf("map %h applied", map));
      round_under_map(txns);
    end
  endtask

  virtual function void check();
    check_bypass_seen(1'b1);
  endfunction
endclass
