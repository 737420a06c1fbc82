// mcast_perf: the multicast figures of the specification at zero load, with zero-wait
// subordinates on every port and an initiator that takes B at once (initiator 0).
// Latency, AW accepted to B at the initiator port, worst of +txns single-beat writes each on an
// idle fabric: a write to a group of every invalidation node, and a write to a group of the
// invalidation node farthest from the initiator alone (its one copy takes the unicast path to
// that node and back; the baseline of the figure). Target at server-mesh: the first at most
// the second + 8 noc_clk cycles. Throughput: 64 single-beat writes to the group of every node
// issued back to back (up to 16 outstanding, four IDs); the figure is the mean interval between
// their B at the initiator from the first to the last, and between their AW acceptances.
// Target at server-mesh: at most 16 noc_clk cycles per multicast. At edge-pair the figures are
// printed without a target. The model checks every copy and B as in the other tests.
class bsn_test_mcast_perf extends bsn_test_mcast_base;
  localparam int unsigned LAT_MARGIN = 8;
  localparam int unsigned RATE_LIMIT = 16;
  localparam int unsigned N_STREAM = 64;
  int unsigned ini;
  int unsigned far_node;
  int unsigned far_hops;
  longint      lat_all;
  longint      lat_one;
  real         b_rate;
  real         aw_rate;
  bit          ran;

  function new(bsn_top_env env);
    super.new("mcast_perf", env, 8);
  endfunction

  virtual function void configure();
    mcast_setup();
    env.set_all_timing_zero_wait();
  endfunction

  function bit is_server();
    return cfg.mesh_x == 4 && cfg.mesh_y == 4;
  endfunction

  // A single-beat write of initiator ini to group g at slot offset ofs, within the packet limit.
  function bsn_axi_txn one_beat(bsn_mcast_seq s, int unsigned g, tb_addr_t ofs, int unsigned id);
    int unsigned bus = cfg.ini_bus_bytes(ini);
    int unsigned sz = (bus < cfg.flit_w / 8) ? bus : cfg.flit_w / 8;
    bsn_axi_txn  t;
    t = s.directed(
        AXI_WR,
        env.model.mcast.slot_base(
            g
        ) + ofs,
        8'd0,
        3'(bsn_axi_txn::clog2_bytes(
            sz
        )),
        1'b0,
        8'(id)
    );
    t.cache = 4'b0011;
    return t;
  endfunction

  // Worst AW-to-B latency in noc_clk cycles of txns writes to group g, each on an idle fabric.
  task latency(int unsigned g, output longint worst);
    bsn_mcast_seq s = mcast_traffic(ini, 0);
    worst = 0;
    for (int unsigned k = 0; k < txns; k++) begin
      bsn_axi_txn t = one_beat(s, g, tb_addr_t'(k * 64), 0);
      bit         ok;
      mc.send_wait(ini, t, ok);
      env.wait_idle(100000, 20);
      noc_cycles(100);
      if (ok && t.t_done != 0 && (t.t_done - t.t_addr) / period > worst)
        worst = (t.t_done - t.t_addr) / period;
    end
  endtask

  task stream();
    bsn_mcast_seq s = mcast_traffic(ini, 0);
    bsn_axi_txn   ts                        [$];
    s.max_out = 16;
    for (int unsigned k = 0; k < N_STREAM; k++) begin
      bsn_axi_txn t = one_beat(s, 0, tb_addr_t'((k % 32) * 16), k % 4);
      bit         ok;
      s.wait_room();
      s.place(t, ok, 1'b1);
      if (!ok) return;
      s.send_one(t);
      ts.push_back(t);
    end
    env.wait_idle();
    begin
      longint b0 = ts[0].t_done;
      longint b1 = ts[0].t_done;
      longint a0 = ts[0].t_addr;
      longint a1 = ts[0].t_addr;
      foreach (ts[k]) begin
        if (ts[k].t_done < b0) b0 = ts[k].t_done;
        if (ts[k].t_done > b1) b1 = ts[k].t_done;
        if (ts[k].t_addr < a0) a0 = ts[k].t_addr;
        if (ts[k].t_addr > a1) a1 = ts[k].t_addr;
      end
      b_rate  = real'(b1 - b0) / real'(period) / real'(N_STREAM - 1);
      aw_rate = real'(a1 - a0) / real'(period) / real'(N_STREAM - 1);
    end
  endtask

  virtual task body();
    int unsigned in = cfg.ini_nodes[0];
    if (!have_inv_ports()) return;
    measure_period();
    foreach (env.inv[k]) env.inv[k].knobs.set_zero_wait();
    ini      = 0;
    far_hops = 0;
    foreach (cfg.inv_nodes[k]) begin
      int unsigned n = cfg.inv_nodes[k];
      int unsigned h = ((cfg.node_x(
          n
      ) > cfg.node_x(
          in
      )) ? cfg.node_x(
          n
      ) - cfg.node_x(
          in
      ) : cfg.node_x(
          in
      ) - cfg.node_x(
          n
      )) + ((cfg.node_y(
          n
      ) > cfg.node_y(
          in
      )) ? cfg.node_y(
          n
      ) - cfg.node_y(
          in
      ) : cfg.node_y(
          in
      ) - cfg.node_y(
          n
      ));
      if (h >= far_hops) begin
        far_hops = h;
        far_node = n;
      end
    end
    set_group(0, env.model.mcast.valid_mask());
    set_group(1, 64'(1) << far_node);
    latency(1, lat_one);
    latency(0, lat_all);
    stream();
    ran = 1'b1;
  endtask

  virtual function void check();
    string tgt_lat = is_server() ? $sformatf("target <= %0d", lat_one + LAT_MARGIN) : "no target";
    string tgt_rate = is_server() ? $sformatf("target <= %0d", RATE_LIMIT) : "no target";
    if (!ran) return;
    mc.copy_report(name);
    $display(
        "MEASURE mcast_zero_load_single=%0d cycles (AW to B, initiator %0d to node %0d, %0d %s",
        lat_one, ini, far_node, far_hops, "hops)");
    $display("MEASURE mcast_zero_load_all=%0d cycles (AW to B, %0d destinations; %s)", lat_all,
             cfg.inv_nodes.size(), tgt_lat);
    $display("MEASURE mcast_stream_b_interval=%.2f cycles per multicast (%0d writes; %s)", b_rate,
             N_STREAM, tgt_rate);
    $display("MEASURE mcast_stream_aw_interval=%.2f cycles per multicast", aw_rate);
    if (is_server() && lat_all > lat_one + LAT_MARGIN)
      bsn_tb_log::error(name, $sformatf(
                        "multicast to all at zero load %0d cycles, above one destination %0d + %0d",
                        lat_all,
                        lat_one,
                        LAT_MARGIN
                        ));
    if (is_server() && b_rate > real'(RATE_LIMIT))
      bsn_tb_log::error(name, $sformatf(
                        "one multicast every %.2f cycles, above %0d", b_rate, RATE_LIMIT));
  endfunction
endclass
