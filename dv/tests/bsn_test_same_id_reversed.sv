// same_id_reversed: same-ID reads to two targets whose responses come back reversed, while the
// reorder buffer is nearly full. Reads of one ID alternate between a slow target (long latency,
// reverse order across its IDs) and a fast zero-wait one, so each later read's data arrives
// before the earlier ones'; ROB_ENTRIES - 2 reads are kept outstanding. With one target
// (edge-pair) the subordinate batches its reads and answers them newest first. Then one round
// of writes the same way for the B channel. The scoreboard checks that every ID still receives
// its data and its write responses in request order.
class bsn_test_same_id_reversed extends bsn_top_test;
  int unsigned slow_t;
  int unsigned fast_t;

  function new(bsn_top_env env);
    super.new("same_id_reversed", env, 3);
  endfunction

  virtual function void configure();
    slow_t = 0;
    fast_t = (cfg.num_tgt > 1) ? 1 : 0;
    foreach (env.ini[i]) env.ini[i].tim.set_zero_wait();
    if (cfg.num_tgt > 1) begin
      env.tgt[slow_t].knobs.lat_min    = 300;
      env.tgt[slow_t].knobs.lat_max    = 400;
      env.tgt[slow_t].knobs.order      = SUB_ORDER_REVERSE;
      env.tgt[slow_t].knobs.batch_n    = 4;
      env.tgt[slow_t].knobs.batch_wait = 600;
      env.tgt[fast_t].knobs.set_zero_wait();
    end else begin
      env.tgt[0].knobs.lat_min    = 0;
      env.tgt[0].knobs.lat_max    = 10;
      env.tgt[0].knobs.order      = SUB_ORDER_REVERSE;
      env.tgt[0].knobs.batch_n    = cfg.rob_entries - 2;
      env.tgt[0].knobs.batch_wait = 600;
    end
  endfunction

  // rounds x (ROB_ENTRIES - 2) reads of IDs 5 and 6 from initiator i, alternating targets.
  task stream(int unsigned i);
    bsn_top_traffic_seq s = env.traffic(i, 0);
    int unsigned        n = cfg.rob_entries - 2;
    s.proto.incr_pct   = 100;
    s.proto.single_pct = 30;
    s.proto.long_pct   = 0;
    s.proto.id_lo      = 5;
    s.proto.id_hi      = 6;
    s.max_out          = n;
    s.gap_max          = 0;
    for (int unsigned r = 0; r < txns; r++) begin
      for (int unsigned k = 0; k < n; k++) begin
        bsn_axi_txn t = s.make(AXI_RD);
        bit         ok;
        s.tgts = '{(k % 2 == 0) ? int'(slow_t) : int'(fast_t)};
        s.wait_room();
        s.place(t, ok);
        if (ok) s.send_one(t);
      end
      while (env.model.ini_out[i] != 0) noc_cycles(1);
    end
    // The same for writes: B of one ID returned in request order although the slow target's
    // responses come last and reversed.
    for (int unsigned k = 0; k < n; k++) begin
      bsn_axi_txn t = s.make(AXI_WR);
      bit         ok;
      s.tgts = '{(k % 2 == 0) ? int'(slow_t) : int'(fast_t)};
      s.wait_room();
      s.place(t, ok);
      if (ok) s.send_one(t);
    end
    while (env.model.ini_out[i] != 0) noc_cycles(1);
  endtask

  protected int unsigned inis[$];

  // The scenario must have happened: responses answered out of order, and each streaming
  // initiator without a width converter (whose adapter FIFOs do not bound its outstanding
  // bursts) with at least ROB_ENTRIES - 4 reads accepted at once (nearly full).
  virtual function void check();
    int unsigned reord = 0;
    foreach (env.tgt[t]) reord += env.tgt[t].drv.n_reordered;
    bsn_tb_log::info(name, $sformatf("%0d responses returned before older ones", reord));
    if (reord == 0) bsn_tb_log::error(name, "no response was returned out of order");
    foreach (inis[k]) begin
      bsn_tb_log::info(
          name, $sformatf(
          "initiator %0d: at most %0d accepted at once", inis[k], env.sb.acc_max[inis[k]]));
      if (cfg.ini_bus_bytes(
              inis[k]
          ) == cfg.flit_w / 8 && env.sb.acc_max[inis[k]] < cfg.rob_entries - 4)
        bsn_tb_log::error(
            name, $sformatf(
            "initiator %0d never had %0d reads accepted at once", inis[k], cfg.rob_entries - 4));
    end
  endfunction

  virtual task body();
    if (cfg.num_ini > 3) inis = '{0, 2, 7};
    else for (int unsigned i = 0; i < cfg.num_ini; i++) inis.push_back(i);
    running = 0;
    foreach (inis[k]) begin
      automatic int unsigned i = inis[k];
      running++;
      fork
        begin
          stream(i);
          running--;
        end
      join_none
    end
    while (running != 0) noc_cycles(1);
  endtask
endclass
