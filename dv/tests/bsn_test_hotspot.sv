// hotspot (server-mesh): 11 batch initiators at QoS 0 saturate one memory target with INCR
// reads and writes of 2 to 16 full-width beats (all on that target's interleaved pages); the
// last initiator (128-bit, QoS 15) is regulated over APB to 25 percent of the target port's
// bandwidth (16 bytes per noc_clk cycle): rate in bytes per agent_clk cycle (8.8) from the
// measured clock periods, depth two reads. TGT_LO_CAP 4 (+hs_locap=, +hs_wpct=, +hs_out= set the
// cap, the batch write percentage and outstanding count). Phase 0, fabric idle: zero-load read
// latency (AR handshake to first R beat). Phase 1, offer at the share: R bandwidth at least 90
// percent of the share, mean read latency at most twice zero-load, every flit of the batch
// initiators (requests and responses) waits in switch allocation less than the router
// document's age bound (SA_AGE_BOUND + NUM_VCS * ports of its router; router probes). Phase 2,
// offer twice the share: R bandwidth within the share plus the depth over the window and at
// least 90 percent of it; the batch initiators take the rest of the saturated R channel: their
// ports receive at least 95 percent of the bytes that the target's R beats of the window carried
// for them (bsn_tgt_rd_bytes; a packed beat of a 64-bit initiator carries fewer than 16). The
// target R channel must be busy on at least 0.80 of the cycles (the test's saturation floor, a
// message of its own); R waiting for the target NI is printed. +hs_throttle=<i> holds batch
// initiator i's READY high on +hs_throttle_pct= percent (default 0) of its cycles during phase
// 2's window. Every phase prints the HP reads' latency per unit (bsn_lat_trace).
// The model checks every admission against the programmed bucket, and that every transaction of
// every batch initiator completes. With regulate = 0 (hotspot_unreg) the regulator stays off,
// the initiator offers twice its share in phase 1 and must take more than it (no phase 2).
class bsn_test_hotspot extends bsn_top_test;
  localparam int unsigned TGT = 0;
  localparam int unsigned RD_BYTES = 256;  // 16 beats of 16 bytes
  localparam real SHARE = 0.25;
  localparam real PORT_BYTES = 16.0;  // per noc_clk cycle
  localparam real BW_MIN = 0.90;  // of the share
  localparam real LAT_MAX = 2.0;  // times zero-load
  localparam real REST_MIN = 0.95;  // of the bytes the target's beats carried for the batch
  // The test's own floor on the target's R beats per cycle (not a customer figure): it reports
  // its miss with a message of its own, apart from the customer's share, latency and wait.
  localparam real SAT_FLOOR = 0.80;
  localparam int unsigned ZL_READS = 16;
  int unsigned lo_cap;  // TGT_LO_CAP: low-class requests at the subordinate
  int unsigned wr_pct;  // batch writes, percent
  int unsigned bat_out;  // outstanding transactions per batch initiator
  int throttle_ini;  // batch initiator throttled in phase 2's window, -1: none
  int unsigned throttle_pct;  // its READY high percentage meanwhile
  bit regulate = 1'b1;
  int unsigned hp;
  int unsigned warm_cyc;
  int unsigned win_cyc;
  longint noc_ps;
  longint hp_ps;
  int unsigned rate_fx;
  int unsigned depth;
  real share_bpns;  // the share in bytes per ns
  real zl_lat;  // ns
  real ld_lat;
  real bw[3];  // HP R bandwidth per phase, bytes per ns
  real tgt_busy[3];  // target R beats per noc_clk cycle
  real tgt_stall[3];  // cycles with an R beat at the target that the target NI does not take
  real batch_bw[3];
  real ini_bw[3][int unsigned];  // R bytes per ns at each initiator's port
  real ini_tgt_bw[3][int unsigned];  // target R beats sent to each initiator, x16 bytes, per ns
  longint ini_bytes[int unsigned];
  bsn_rsp_dst_count rsp_count;  // target R beats by destination, from the target NI's link
  bsn_tgt_rd_bytes rd_bytes;  // bytes the target's R beats carried, by initiator
  real carried_bw[3];  // bytes per ns the target's beats carried for the batch initiators
  real ini_carried_bw[3][int unsigned];
  bsn_top_traffic_seq batch[$];
  bsn_axi_txn hp_sent[3][$];
  int unsigned hp_phase;  // the phase whose offer runs; 0: none
  longint hp_beats;
  longint tgt_beats;
  longint tgt_stall_cyc;
  longint batch_beats;
  bit counting;
  bsn_lat_trace trace;
  longint ph_from[3];  // AR window of each phase for the latency breakdown
  longint ph_to[3];

  function new(bsn_top_env env, string name = "hotspot");
    super.new(name, env, 400);
    if (!$value$plusargs("hs_warm=%d", warm_cyc)) warm_cyc = 1500;
    if (!$value$plusargs("hs_win=%d", win_cyc)) win_cyc = 3000;
    if (!$value$plusargs("hs_locap=%d", lo_cap)) lo_cap = 4;
    if (!$value$plusargs("hs_wpct=%d", wr_pct)) wr_pct = 50;
    if (!$value$plusargs("hs_out=%d", bat_out)) bat_out = 16;
    if (!$value$plusargs("hs_throttle=%d", throttle_ini)) throttle_ini = -1;
    if (!$value$plusargs("hs_throttle_pct=%d", throttle_pct)) throttle_pct = 0;
  endfunction

  virtual function void configure();
    env.set_all_timing_zero_wait();
    hp = cfg.num_ini - 1;
  endfunction

  // R beats of the HP initiator (agent clock) and of the target and batch ports (noc clock).
  task count_hp();
    forever begin
      @(posedge env.ini_cif[hp].clk);
      if (counting && env.ini[hp].mon.vif.rvalid && env.ini[hp].mon.vif.rready) hp_beats++;
    end
  endtask

  task count_tgt();
    forever begin
      @(posedge env.noc_cif.clk);
      if (counting && env.tgt[TGT].mon.vif.rvalid && env.tgt[TGT].mon.vif.rready) tgt_beats++;
      if (counting && env.tgt[TGT].mon.vif.rvalid && !env.tgt[TGT].mon.vif.rready) tgt_stall_cyc++;
    end
  endtask

  task count_batch(int unsigned i);
    forever begin
      @(posedge env.ini_cif[i].clk);
      if (counting && env.ini[i].mon.vif.rvalid && env.ini[i].mon.vif.rready) begin
        batch_beats += cfg.ini_bus_bytes(i);
        ini_bytes[i] += cfg.ini_bus_bytes(i);
      end
    end
  endtask

  function bsn_axi_txn hp_read(int unsigned k);
    bsn_axi_txn t = new();
    t.dir       = AXI_RD;
    t.ini       = int'(hp);
    t.bus_bytes = cfg.ini_bus_bytes(hp);
    t.id        = 8'(k % 8);
    t.len       = 15;
    t.size      = 3'(bsn_axi_txn::clog2_bytes(t.bus_bytes));
    t.burst     = BURST_INCR_C;
    t.cache     = 4'b0011;
    t.qos       = 4'd15;
    t.addr      = tb_addr_t'((k * RD_BYTES) % 4096);
    return t;
  endfunction

  // HP reads, one every gap_ps, while phase ph lasts; into hp_sent[ph].
  task hp_offer(int unsigned ph, real gap_ps);
    bsn_top_traffic_seq s = env.traffic(hp, 0);
    longint             t0 = $time;
    int unsigned        k = 0;
    s.tgts    = '{int'(TGT)};
    s.max_out = 32;
    while (hp_phase == ph) begin
      bsn_axi_txn t = hp_read(k);
      bit         ok;
      s.wait_room();
      if (hp_phase != ph) break;
      s.place(t, ok);
      if (ok) begin
        s.send_one(t);
        hp_sent[ph].push_back(t);
      end
      k++;
      while ($time < t0 + longint'(real'(k) * gap_ps) && hp_phase == ph)
      @(posedge env.ini_cif[hp].clk);
    end
  endtask

  // Latency breakdown of the HP reads, from the AXI monitors of the HP and target ports and the
  // flit monitors of their two NIs.
  function void start_trace();
    int unsigned hp_node = cfg.ini_nodes[hp];
    int unsigned tgt_node = cfg.tgt_nodes[TGT];
    trace = new("lat_trace", hp, TGT, hp_node, cfg.mesh_x);
    env.ini[hp].mon.add_listener(trace);
    env.tgt[TGT].mon.add_listener(trace);
    rsp_count = new(cfg.mesh_x);
    rd_bytes  = new(env.model, TGT);
    env.tgt[TGT].mon.add_listener(rd_bytes);
    foreach (env.flit_mons[k]) begin
      virtual bsn_tb_flit_if v = env.flit_mons[k].vif;
      bsn_lat_tap            tap;
      if (v.is_tgt && v.is_out && v.node == int'(tgt_node))
        env.flit_mons[k].lmon.listeners.push_back(rsp_count);
      if (v.is_tgt ? (v.node != int'(tgt_node)) : (v.node != int'(hp_node))) continue;
      tap = new(trace, v.is_tgt, v.is_out);
      env.flit_mons[k].lmon.listeners.push_back(tap);
    end
    trace.enabled = 1'b1;
  endfunction

  // Zero-load: one read at a time, fabric idle.
  task zero_load();
    bsn_top_traffic_seq s = env.traffic(hp, 0);
    real                sum = 0.0;
    s.tgts = '{int'(TGT)};
    for (int unsigned k = 0; k < ZL_READS; k++) begin
      bsn_axi_txn t = hp_read(k);
      bit         ok;
      s.place(t, ok);
      if (!ok) continue;
      s.send_one(t);
      hp_sent[0].push_back(t);
      env.wait_idle(20000, 20);
    end
    foreach (hp_sent[0][k]) sum += real'(hp_sent[0][k].t_first - hp_sent[0][k].t_addr) / 1000.0;
    zl_lat = (hp_sent[0].size() == 0) ? 0.0 : sum / real'(hp_sent[0].size());
  endtask

  function real mean_lat(int unsigned ph, longint from_t, longint to_t);
    real         sum = 0.0;
    int unsigned n = 0;
    foreach (hp_sent[ph][k]) begin
      bsn_axi_txn t = hp_sent[ph][k];
      if (t.t_addr < from_t || t.t_addr > to_t || t.t_first == 0) continue;
      sum += real'(t.t_first - t.t_addr) / 1000.0;
      n++;
    end
    return (n == 0) ? 0.0 : sum / real'(n);
  endfunction

  // Throttle (on = 1) or release batch initiator throttle_ini: its READY (R and B) high on
  // throttle_pct percent of its cycles, else always.
  function void throttle(bit on);
    if (throttle_ini == int'(hp) || throttle_ini >= int'(cfg.num_ini)) begin
      bsn_tb_log::error(name, $sformatf("+hs_throttle=%0d is no batch initiator", throttle_ini));
      return;
    end
    env.ini[throttle_ini].tim.ready_pct = on ? throttle_pct : 100;
    if (on)
      bsn_tb_log::info(name, $sformatf(
                       "phase 2 window: batch initiator %0d READY high on %0d percent of cycles",
                       throttle_ini,
                       throttle_pct
                       ));
  endfunction

  // One measured window of win_cyc noc_clk cycles after warm_cyc of warm-up.
  task window(int unsigned ph, output longint t0, output longint t1);
    noc_cycles(warm_cyc);
    hp_beats      = 0;
    tgt_beats     = 0;
    tgt_stall_cyc = 0;
    batch_beats   = 0;
    for (int unsigned i = 0; i < cfg.num_ini; i++) ini_bytes[i] = 0;
    rsp_count.clear();
    rd_bytes.clear();
    rsp_count.enabled = 1'b1;
    rd_bytes.enabled  = 1'b1;
    counting          = 1'b1;
    t0                = $time;
    env.model.qos.open_window();
    if (ph == 2 && throttle_ini >= 0) throttle(1'b1);
    noc_cycles(win_cyc);
    if (ph == 2 && throttle_ini >= 0) throttle(1'b0);
    counting          = 1'b0;
    rsp_count.enabled = 1'b0;
    rd_bytes.enabled  = 1'b0;
    t1                = $time;
    env.model.qos.close_window();
    bw[ph]         = real'(hp_beats * 16) / (real'(t1 - t0) / 1000.0);
    tgt_busy[ph]   = real'(tgt_beats) / real'(win_cyc);
    tgt_stall[ph]  = real'(tgt_stall_cyc) / real'(win_cyc);
    batch_bw[ph]   = real'(batch_beats) / (real'(t1 - t0) / 1000.0);
    carried_bw[ph] = 0.0;
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      ini_bw[ph][i] = real'((i == hp) ? hp_beats * 16 : ini_bytes[i]) / (real'(t1 - t0) / 1000.0);
      ini_carried_bw[ph][i] = real'(rd_bytes.bytes_of(i)) / (real'(t1 - t0) / 1000.0);
      if (i != hp) carried_bw[ph] += ini_carried_bw[ph][i];
      ini_tgt_bw[ph][i] = real'(rsp_count.beats_of(cfg.ini_nodes[i])) * PORT_BYTES /
          (real'(t1 - t0) / 1000.0);
    end
    bsn_tb_log::info(name, $sformatf(
                     "phase %0d: HP %0.3f B/ns (share %0.3f), batch %0.3f B/ns, target R %0.3f %s",
                     ph,
                     bw[ph],
                     share_bpns,
                     batch_bw[ph],
                     tgt_busy[ph],
                     "beats per noc_clk cycle"
                     ));
  endtask

  virtual task body();
    bsn_tb_router_pkg::bsn_tb_router_rec rec = bsn_tb_router_pkg::bsn_tb_router_rec::get();
    bit                                  ok;
    bit                                  e;
    longint                              t0;
    longint                              t1;
    real                                 offer;
    bsn_qos_prog::measure_period(env.noc_cif, noc_ps);
    env.qos.measure_periods(env.ini_cif);
    hp_ps      = env.model.qos.period_ps[hp];
    share_bpns = SHARE * PORT_BYTES / (real'(noc_ps) / 1000.0);
    // Bytes per agent_clk cycle, 8.8, rounded to the nearest step.
    rate_fx    = int'(SHARE * PORT_BYTES * real'(hp_ps) / real'(noc_ps) * 256.0 + 0.5);
    depth      = 2 * RD_BYTES;
    bsn_tb_log::info(name, $sformatf(
                     "noc_clk %0d ps, agent_clk of initiator %0d %0d ps: share %0.3f B/ns = %s",
                     noc_ps,
                     hp,
                     hp_ps,
                     share_bpns,
                     $sformatf(
                         "%0d/256 B per agent cycle, depth %0d B", rate_fx, depth
                     )
                     ));
    env.apb.write(bsn_regs_pkg::REG_TGT_LO_CAP, lo_cap, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on TGT_LO_CAP");
    if (regulate) begin
      env.qos.program_set(hp, bsn_qos_prog::make_set(1, rate_fx, depth, 0, 0, 0, 0, 0));
      env.qos.wait_applied(hp, ok);
    end
    for (int unsigned i = 0; i < cfg.num_ini; i++)
      if (i != hp) rec.track_node[int'(cfg.ini_nodes[i])] = 1'b1;
    rec.enabled = 1'b1;
    start_trace();
    ph_from[0] = $time;
    zero_load();
    ph_to[0] = $time;
    bsn_tb_log::info(name, $sformatf("phase 0: zero-load read latency %0.2f ns", zl_lat));
    fork
      count_hp();
      count_tgt();
    join_none
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      automatic int unsigned ii = i;
      if (i == hp) continue;
      fork
        count_batch(ii);
      join_none
    end
    // Batch load: INCR reads and writes of 2 to 16 beats at QoS 0, target TGT only.
    rec.clear_stats();
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_top_traffic_seq s;
      if (i == hp) continue;
      s                     = env.traffic(i, txns);
      s.tgts                = '{int'(TGT)};
      s.write_pct           = wr_pct;
      s.max_out             = bat_out;
      s.gap_max             = 0;
      s.proto.qos_lo        = 4'd0;
      s.proto.qos_hi        = 4'd0;
      s.proto.incr_pct      = 100;
      s.proto.wrap_pct      = 0;
      s.proto.narrow_pct    = 0;
      s.proto.long_pct      = 0;
      s.proto.single_pct    = 0;
      s.proto.unaligned_pct = 0;
      s.proto.excl_pct      = 0;
      batch.push_back(s);
    end
    running = 0;
    foreach (batch[k]) begin
      automatic bsn_top_traffic_seq s = batch[k];
      running++;
      fork
        begin
          s.body();
          running--;
        end
      join_none
    end
    // Phase 1: the share (regulated) or twice the share (unregulated).
    offer    = regulate ? share_bpns : 2.0 * share_bpns;
    hp_phase = 1;
    fork
      hp_offer(1, real'(RD_BYTES) / offer * 1000.0);
    join_none
    window(1, t0, t1);
    ph_from[1] = t0;
    ph_to[1]   = t1;
    ld_lat     = mean_lat(1, t0, t1);
    if (regulate) begin
      hp_phase = 2;
      fork
        hp_offer(2, real'(RD_BYTES) / (2.0 * share_bpns) * 1000.0);
      join_none
      window(2, t0, t1);
      ph_from[2] = t0;
      ph_to[2]   = t1;
    end
    hp_phase    = 0;
    rec.enabled = 1'b0;
    foreach (batch[k]) batch[k].stop = 1'b1;
    while (running != 0) noc_cycles(1);
  endtask

  // Per initiator in phase ph: R bytes at its port, and the R beats the target sent to its node
  // at 16 bytes each (the target's bus width); with the sums over the batch initiators.
  function void print_per_ini(int unsigned ph);
    real at_port = 0.0;
    real at_tgt = 0.0;
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      $display("MEASURE make test, top test %s: phase %0d initiator %0d (%0d-bit, node %0d): %s",
               name, ph, i, 8 * cfg.ini_bus_bytes(i), cfg.ini_nodes[i],
               $sformatf("R %0.3f B/ns at its port, target R beats to it x 16 B = %0.3f B/ns, %s",
                         ini_bw[ph][i], ini_tgt_bw[ph][i],
                         $sformatf("bytes they carried for it %0.3f B/ns (%0d beats)",
                                   ini_carried_bw[ph][i], rd_bytes.beats_of(i))));
      if (i == hp) continue;
      at_port += ini_bw[ph][i];
      at_tgt += ini_tgt_bw[ph][i];
    end
    $display("MEASURE make test, top test %s: phase %0d batch: %0.3f B/ns at their ports, %s",
             name, ph, at_port,
             $sformatf(
                 "target R beats to them x 16 B = %0.3f B/ns, bytes those beats carried %0.3f B/ns",
                 at_tgt, carried_bw[ph]));
  endfunction

  virtual function void check();
    bsn_tb_router_pkg::bsn_tb_router_rec rec = bsn_tb_router_pkg::bsn_tb_router_rec::get();
    int                                  p;
    longint                              wmax;
    int unsigned                         bound;
    $display("MEASURE make test, top test %s: hp_zero_load_read_latency=%0.2f ns", name, zl_lat);
    for (int ph = 0; ph <= (regulate ? 2 : 1); ph++)
    if (trace.report(name, $sformatf("phase %0d HP", ph), ph_from[ph], ph_to[ph], noc_ps) == 0)
      bsn_tb_log::error(name, $sformatf("latency breakdown: no complete HP read in phase %0d", ph));
    $display("MEASURE make test, top test %s: hp_loaded_read_latency=%0.2f ns (limit %0.2f)", name,
             ld_lat, LAT_MAX * zl_lat);
    $display("MEASURE make test, top test %s: hp_bw_phase1=%0.3f B/ns = %0.1f%% of share %0.3f",
             name, bw[1], 100.0 * bw[1] / share_bpns, share_bpns);
    $display(
        "MEASURE make test, top test %s: target_r_busy_phase1=%0.3f, batch_bw_phase1=%0.3f B/ns",
        name, tgt_busy[1], batch_bw[1]);
    $display("MEASURE make test, top test %s: target_r_stalled_phase1=%0.3f %s", name,
             tgt_stall[1], "(R valid, not taken by the target NI)");
    print_per_ini(1);
    if (!regulate) begin
      if (bw[1] <= 1.1 * share_bpns)
        bsn_tb_log::error(
            name, $sformatf(
            "unregulated, offering twice its share: %0.3f B/ns, not above the share", bw[1]));
      return;
    end
    $display(
        "MEASURE make test, top test %s: hp_bw_phase2=%0.3f B/ns = %0.1f%% of share, offered 200%%",
        name, bw[2], 100.0 * bw[2] / share_bpns);
    $display(
        "MEASURE make test, top test %s: target_r_busy_phase2=%0.3f, batch_bw_phase2=%0.3f B/ns",
        name, tgt_busy[2], batch_bw[2]);
    $display("MEASURE make test, top test %s: target_r_stalled_phase2=%0.3f %s", name,
             tgt_stall[2], "(R valid, not taken by the target NI)");
    print_per_ini(2);
    if (bw[1] < BW_MIN * share_bpns)
      bsn_tb_log::error(name, $sformatf(
                        "phase 1: %0.3f B/ns, below %0.0f%% of the share %0.3f B/ns",
                        bw[1],
                        100.0 * BW_MIN,
                        share_bpns
                        ));
    if (zl_lat <= 0.0 || ld_lat <= 0.0 || ld_lat > LAT_MAX * zl_lat)
      bsn_tb_log::error(name, $sformatf(
                        "phase 1: mean read latency %0.2f ns, zero-load %0.2f ns (limit x%0.1f)",
                        ld_lat,
                        zl_lat,
                        LAT_MAX
                        ));
    if (bw[2] < BW_MIN * share_bpns)
      bsn_tb_log::error(name, $sformatf(
                        "phase 2: %0.3f B/ns, below %0.0f%% of the share", bw[2], 100.0 * BW_MIN));
    // Held to the rate within the depth (the R data of the window may include one depth of
    // reads admitted before it and one read in flight).
    if (bw[2] > share_bpns * 1.01 + real'(depth + RD_BYTES) / (real'(win_cyc * noc_ps) / 1000.0))
      bsn_tb_log::error(
          name, $sformatf(
          "phase 2: %0.3f B/ns, above the share %0.3f B/ns plus the depth", bw[2], share_bpns));
    // The target's R channel stays saturated, and what the HP initiator leaves goes to the
    // batch initiators.
    for (int ph = 1; ph <= 2; ph++)
    if (tgt_busy[ph] < SAT_FLOOR)
      bsn_tb_log::error(name, $sformatf(
                        "phase %0d: target R busy %0.3f beats per cycle, %s %0.2f",
                        ph,
                        tgt_busy[ph],
                        "below the test's saturation floor",
                        SAT_FLOOR
                        ));
    // The rest: the bytes that the target's R beats of the window carried for the batch
    // initiators (each beat's active lanes inside its initiator read), at least 95 percent of
    // which their ports must receive in the same window.
    $display(
        "MEASURE make test, top test %s: phase 2 batch_rest=%0.3f B/ns of %0.3f B/ns %s", name,
        batch_bw[2], carried_bw[2],
        $sformatf(
            "carried for them by the target's beats (%0.1f%%, floor %0.0f%%; %0d target ARs %s)",
            (carried_bw[2] > 0.0) ? 100.0 * batch_bw[2] / carried_bw[2] : 0.0, 100.0 * REST_MIN,
            rd_bytes.n_unmatched, "unmatched"));
    if (rd_bytes.n_ambiguous != 0)
      bsn_tb_log::info(
          name, $sformatf(
          "%0d target ARs matched one of several equal initiator reads", rd_bytes.n_ambiguous));
    if (carried_bw[2] <= 0.0 || rd_bytes.n_unmatched != 0)
      bsn_tb_log::error(name, $sformatf(
                        "phase 2: bytes carried for the batch initiators not measured (%0d %s)",
                        rd_bytes.n_unmatched,
                        "target ARs matched no initiator read"
                        ));
    else if (batch_bw[2] < REST_MIN * carried_bw[2])
      bsn_tb_log::error(name, $sformatf(
                        "phase 2: batch initiators %0.3f B/ns, below %0.0f%% of the %0.3f B/ns %s",
                        batch_bw[2],
                        100.0 * REST_MIN,
                        carried_bw[2],
                        "the target's R beats carried for them"
                        ));
    // Switch-allocation wait of the batch initiators' flits, against the age bound.
    p = (rec.pipe_min[0] < rec.pipe_min[1]) ? int'(rec.pipe_min[0]) : int'(rec.pipe_min[1]);
    if (p < 1) p = 1;
    if (p > bsn_tb_router_pkg::bsn_tb_router_rec::MAX_PIPE)
      p = bsn_tb_router_pkg::bsn_tb_router_rec::MAX_PIPE;
    wmax = (rec.wait_max[1][0][p] > rec.wait_max[1][1][p]) ? rec.wait_max[1][0][p] :
        rec.wait_max[1][1][p];
    bound = rec.age_wait_bound(cfg.sa_age_bound, 1, 1);
    $display("MEASURE make test, top test %s: batch_sa_wait_max=%0d cycles (%0d flits over %s)",
             name, wmax, rec.over_bound[1][p], "their router's bound; interior bound 36");
    bsn_tb_log::info(name, $sformatf(
                     "router probes: %0d flits followed, %0d unmatched, pipeline %0d/%0d cycles",
                     rec.n_flits,
                     rec.n_unmatched,
                     rec.pipe_min[1],
                     rec.pipe_min[0]
                     ));
    if (rec.n_flits == 0 || rec.n_unmatched != 0)
      bsn_tb_log::error(
          name, $sformatf(
          "router probes followed %0d flits, %0d unmatched", rec.n_flits, rec.n_unmatched));
    if (rec.over_bound[1][p] != 0)
      bsn_tb_log::error(name, $sformatf(
                        "%0d flits of the batch initiators waited at least the age bound %s %0d",
                        rec.over_bound[1][p],
                        "in switch allocation, worst",
                        wmax
                        ));
    foreach (batch[k])
    if (batch[k].sent.size() == 0)
      bsn_tb_log::error(name, $sformatf("batch initiator %0d sent nothing", batch[k].ini));
  endfunction
endclass
