// rob_adaptive: the reorder buffer under out-of-order returns with adaptive response routing.
// One initiator (server-mesh: initiator 2 at (0,1), target 3 at (2,3); edge-pair: initiator 0
// at (0,0), the target at (1,1)) issues same-ID 32-beat INCR reads and writes, each split by
// its NI into two 16-beat packets, keeping ROB_ENTRIES - 2 reorder-buffer slots in use (two per
// transaction). The responses have two minimal paths; a second initiator's long reads from the
// same target return along the XY path (server-mesh: initiator 10 at (0,3); edge-pair:
// initiator 2 at (0,1)). At server-mesh a third initiator (6, at (0,2)) reads from target 2 at
// (1,3), whose responses share the output W of router (1,3) with the XY path: the contention
// there delays the responses on the XY path and raises the congestion value of port W at (2,3),
// so adaptive responses take the other minimal port. The subordinate answers in random order
// with a latency of up to LAT_MAX cycles, long enough that the two parts of one transaction are
// often ready together and sent back to back. Knobs: +rob_lat=N (latency), +rob_mix=1 (reads
// and writes alternate instead of a read phase and a write phase), +rob_cross=I and
// +rob_cross_tgt=T (the crossing initiator and its target; -1: none). The router probes record
// every response's path and the NI monitors the arrival order of the parts. Checked: the
// scoreboard and model check order per ID and every data byte; the run must include, for reads
// and for writes, at least one split transaction whose two parts took different paths and
// arrived reversed (counts reported), and the initiator must have had at least
// ROB_ENTRIES - 4 slots' worth of transactions accepted at once.
class bsn_test_rob_adaptive extends bsn_top_test;
  int unsigned      ini;
  int unsigned      tgt;
  int unsigned      bg_ini;
  bsn_top_split_mon req_mon;
  bsn_top_split_mon rsp_mon;
  bsn_axi_txn       mine         [$];
  int unsigned      n_split      [2];
  int unsigned      n_diff_path  [2];
  int unsigned      n_reversed   [2];
  int unsigned      n_both       [2];
  int unsigned      n_no_arrival;
  int unsigned      n_no_path;
  bit               fg_done;
  string            kind         [2]  = '{"reads", "writes"};
  localparam int unsigned LAT_MAX = 100;
  int unsigned mix       = 0;
  int unsigned lat       = LAT_MAX;
  int          cross_ini = -1;
  int unsigned cross_tgt = 0;

  function new(bsn_top_env env);
    super.new("rob_adaptive", env, 4);
  endfunction

  virtual function void configure();
    if (cfg.num_ini > 3) begin
      ini       = 2;
      tgt       = 3;
      bg_ini    = 10;
      cross_ini = 6;
      cross_tgt = 2;
    end else begin
      ini    = 0;
      tgt    = 0;
      bg_ini = 2;
    end
    void'($value$plusargs("rob_mix=%d", mix));
    void'($value$plusargs("rob_lat=%d", lat));
    void'($value$plusargs("rob_cross=%d", cross_ini));
    void'($value$plusargs("rob_cross_tgt=%d", cross_tgt));
    env.set_all_timing_zero_wait();
    env.tgt[tgt].knobs.lat_min = 0;
    env.tgt[tgt].knobs.lat_max = lat;
    env.tgt[tgt].knobs.order   = SUB_ORDER_RANDOM;
  endfunction

  // Background: long reads of initiator bi from target bt.
  task background(int unsigned bi, int unsigned bt);
    bsn_top_traffic_seq s = env.traffic(bi, 0);
    s.tgts             = '{int'(bt)};
    s.max_out          = 16;
    s.gap_max          = 0;
    s.write_pct        = 0;
    s.proto.incr_pct   = 100;
    s.proto.long_pct   = 100;
    s.proto.narrow_pct = 0;
    s.proto.max_len    = 63;
    s.num_txns         = 1000000;
    while (!fg_done) begin
      bsn_axi_txn t;
      bit         ok;
      s.wait_room();
      t = s.make(AXI_RD);
      s.place(t, ok);
      if (ok) s.send_one(t);
    end
  endtask

  function bsn_axi_txn split_txn(axi_dir_e dir, int unsigned k);
    bsn_axi_txn  t = new();
    int unsigned bb = cfg.ini_bus_bytes(ini);
    t.dir       = dir;
    t.ini       = int'(ini);
    t.bus_bytes = bb;
    t.id        = 8'(5);
    t.len       = 31;
    t.size      = 3'($clog2(bb));
    t.burst     = BURST_INCR_C;
    t.cache     = 4'b0011;
    t.qos       = 4'd0;
    t.addr      = tb_addr_t'((k % (4096 / (32 * bb))) * 32 * bb);
    if (dir == AXI_WR) t.fill_write_data();
    return t;
  endfunction

  task foreground();
    bsn_top_traffic_seq s = env.traffic(ini, 0);
    int unsigned        n = (cfg.rob_entries - 2) / 2;
    s.tgts    = '{int'(tgt)};
    s.max_out = n;
    for (int unsigned r = 0; r < txns; r++) begin
      for (int unsigned d = 0; d < 2; d++) begin
        for (int unsigned k = 0; k < 2 * n; k++) begin
          bsn_axi_txn t = split_txn(
              ((mix ? k % 2 : d) != 0) ? AXI_WR : AXI_RD, r * 4 * n + (mix ? 2 * n * d : 0) + k
          );
          bit ok;
          s.wait_room();
          s.place(t, ok);
          if (ok) begin
            s.send_one(t);
            mine.push_back(t);
          end
        end
      end
    end
    while (env.model.ini_out[ini] != 0) noc_cycles(1);
    fg_done = 1'b1;
  endtask

  virtual task body();
    bsn_tb_router_pkg::bsn_tb_router_rec rec = bsn_tb_router_pkg::bsn_tb_router_rec::get();
    int unsigned                         node = cfg.ini_nodes[ini];
    req_mon = new(node, cfg.mesh_x, null);
    rsp_mon = new(node, cfg.mesh_x, req_mon);
    foreach (env.flit_mons[k]) begin
      if (env.flit_mons[k].vif.is_tgt || env.flit_mons[k].vif.node != int'(node)) continue;
      if (env.flit_mons[k].vif.is_out) env.flit_mons[k].lmon.listeners.push_back(req_mon);
      else env.flit_mons[k].lmon.listeners.push_back(rsp_mon);
    end
    rec.enabled = 1'b1;
    fg_done     = 1'b0;
    fork
      background(bg_ini, tgt);
    join_none
    if (cross_ini >= 0) begin
      fork
        background(cross_ini, cross_tgt);
      join_none
    end
    foreground();
  endtask

  virtual function void check();
    int unsigned bb = cfg.ini_bus_bytes(ini);
    foreach (mine[j]) begin
      bsn_axi_txn              t = mine[j];
      bit                      w = (t.dir == AXI_WR);
      bsn_top_split_mon::arr_t a0;
      bsn_top_split_mon::arr_t a1;
      bit                      ok0;
      bit                      ok1;
      ok0 = rsp_mon.take(w, 40'(t.addr), a0);
      ok1 = rsp_mon.take(w, 40'(t.addr + 16 * bb), a1);
      if (!ok0 || !ok1) begin
        n_no_arrival++;
        continue;
      end
      n_split[w]++;
      if (a0.path == "" || a1.path == "") n_no_path++;
      if (n_split[w] == 1)
        bsn_tb_log::info(name, $sformatf("first split %s: paths %s/ %s", kind[w], a0.path, a1.path
                         ));
      if (a0.path != a1.path) n_diff_path[w]++;
      if (a1.seq < a0.seq) n_reversed[w]++;
      if (a0.path != a1.path && a1.seq < a0.seq) begin
        if (n_both[w] == 0)
          bsn_tb_log::info(name, $sformatf(
                           "%s %s: part 1 via %s arrived before part 0 via %s",
                           kind[w],
                           t.sprint(),
                           a1.path,
                           a0.path
                           ));
        n_both[w]++;
      end
    end
    for (int w = 0; w < 2; w++)
    $display(
        "MEASURE make test, top test %s (%s): %s %0d split, %0d on two paths, %0d %s, %0d both",
        name,
        cfg.name,
        kind[w],
        n_split[w],
        n_diff_path[w],
        n_reversed[w],
        "reversed",
        n_both[w]
    );
    if (n_no_path != 0)
      bsn_tb_log::error(
          name, $sformatf(
          "%0d split transactions with a response whose path the probes missed", n_no_path));
    if (n_no_arrival != 0)
      bsn_tb_log::error(
          name, $sformatf(
          "%0d split transactions without both parts' responses seen at the NI", n_no_arrival));
    for (int w = 0; w < 2; w++)
    if (n_both[w] == 0)
      bsn_tb_log::error(
          name, $sformatf(
          "no split %s had its parts on different paths and arriving reversed", kind[w]));
    bsn_tb_log::info(name, $sformatf(
                     "initiator %0d: at most %0d transactions accepted at once (%0d slots)",
                     ini,
                     env.sb.acc_max[ini],
                     2 * env.sb.acc_max[ini]
                     ));
    if (2 * env.sb.acc_max[ini] < cfg.rob_entries - 4)
      bsn_tb_log::error(name, $sformatf(
                        "initiator %0d never had %0d slots' worth of split transactions accepted",
                        ini,
                        cfg.rob_entries - 4
                        ));
  endfunction
endclass
