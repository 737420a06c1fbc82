// throughput: sustained rates of the specification with rready and bready high.
// - allocation: one slot per cycle while slots are free;
// - R from the RAM: the buffer full of read slots (several streams, split bursts) whose responses
//   all arrived while rready was low, then rready high: one beat per cycle across slot, burst
//   and stream boundaries;
// - ingress and cut-through: read responses back to back on net_in, one flit per cycle, each
//   credited; R keeps pace with the incoming beats (bypass at the head of each stream);
// - B: one B per cycle from a full B queue; with split writes whose responses arrive back to
//   back, one B-queue entry (internal part or B) per cycle, counted as retire_b pulses.
// Each rate is printed as a MEASURE line and fails below its target.
class bsn_rob_tb_test_throughput extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "throughput");
  endfunction

  virtual function void configure();
    cfg.alloc_gap_pct = 0;
    cfg.net_gap_pct   = 0;
    cfg.max_active    = 4;
    cfg.max_pkts      = 1;
    cfg.rresp_w       = '{1, 0, 0, 0};
    cfg.max_cycles    = 200000;
  endfunction

  // A rate of n events from cycle first to last; a negative target marks an offered load that is
  // printed for reference only.
  function void rate(string key, longint n, longint first, longint last, real target, string unit);
    real r;
    r = (last >= first && first >= 0) ? real'(n) / real'(last - first + 1) : 0.0;
    if (target < 0.0) begin
      $display("MEASURE %s=%0.3f %s (%0d in %0d cycles, offered load, no target)", key, r, unit, n,
               last - first + 1);
      return;
    end
    $display("MEASURE %s=%0.3f %s (%0d in %0d cycles, target >= %0.3f)", key, r, unit, n,
             last - first + 1, target);
    if (r < target - 1.0e-9)
      tb_error($sformatf("%s = %0.3f below its target %0.3f", key, r, target));
  endfunction

  // Step until n events of the given kind: 0 R handshake, 1 B handshake, 2 retire_b, 3 allocation.
  task count_events(int kind, longint n, output longint first, output longint last);
    longint k;
    bit     e;
    k     = 0;
    first = -1;
    last  = -1;
    while (k < n) begin
      env.step();
      case (kind)
        0: e = env.s.rvalid && env.s.rready;
        1: e = env.s.bvalid && env.s.bready;
        2: e = env.s.retire_b_valid;
        default: e = env.s.alloc_valid;
      endcase
      if (e) begin
        if (first < 0) first = env.cycle;
        last = env.cycle;
        k++;
      end
    end
  endtask

  function void release_all(bsn_rob_tb_txn ts[$]);
    foreach (ts[i]) env.net.release_txn(ts[i], env.cycle + 1, 0);
  endfunction

  virtual task body();
    bsn_rob_tb_txn ts      [$];
    longint        first;
    longint        last;
    longint        beats;
    longint        f_first;
    longint        f_last;
    longint        crd0;
    int unsigned   nstr;
    nstr                = (cfg.streams < 4) ? cfg.streams : 4;

    // Allocation rate: one single-beat read per slot
    env.sink.ready_mode = 1;
    for (int unsigned i = 0; i < cfg.entries; i++) begin
      ts.push_back(env.dir_txn(1'b0, i % cfg.streams, 1, 1'b0));
      ts[i].hold = 1'b1;
      env.send(ts[i]);
    end
    count_events(3, cfg.entries, first, last);
    rate("rob_alloc_per_cycle", cfg.entries, first, last, 1.0, "slots/cycle");
    release_all(ts);
    env.wait_idle();

    // R from the RAM: full buffer, responses in while rready is low
    ts.delete();
    env.sink.ready_mode = 2;
    cfg.vc_switch_pct   = 50;
    beats               = 0;
    for (int unsigned i = 0; i < cfg.entries / 2; i++) begin
      ts.push_back(env.dir_txn(1'b0, i % nstr, 32, 1'b0, '{16, 16}));
      ts[i].hold = 1'b1;
      beats += 32;
      env.send(ts[i]);
    end
    wait_driver();
    release_all(ts);
    while (!env.net.idle()) env.step();
    env.step(20);
    env.sink.ready_mode = 1;
    count_events(0, beats, first, last);
    rate("rob_r_beats_per_cycle_ram", beats, first, last, 1.0, "beats/cycle");
    env.wait_idle();

    // Ingress and cut-through: responses back to back in allocation order on one VC
    ts.delete();
    cfg.net_fifo      = 1'b1;
    cfg.vc_switch_pct = 0;
    beats             = 0;
    for (int unsigned i = 0; i < cfg.entries; i++) begin
      ts.push_back(env.dir_txn(1'b0, i % nstr, 16, 1'b0));
      ts[i].hold = 1'b1;
      beats += 16;
      env.send(ts[i]);
    end
    wait_driver();
    env.step(5);
    crd0                     = env.net.credits;
    env.net.first_flit_cycle = -1;
    release_all(ts);
    count_events(0, beats, first, last);
    f_first = env.net.first_flit_cycle;
    f_last  = env.net.last_flit_cycle;
    env.step(2);
    rate("rob_sink_flits_per_cycle", env.net.credits - crd0, f_first + 1, f_last + 1, 1.0,
         "credits/cycle");
    rate("rob_in_beats_per_cycle", beats, f_first, f_last, -1.0, "beats/cycle");
    rate("rob_r_beats_per_cycle_cut_through", beats, first, last,
         real'(beats) / real'(f_last - f_first + 1), "beats/cycle");
    measure("rob_last_beat_in_to_last_r", last - f_last, 2);
    cfg.net_fifo = 1'b0;
    env.wait_idle();

    // B from a full B queue: single-part writes, responses in while bready is low
    ts.delete();
    env.sink.ready_mode = 2;
    for (int unsigned i = 0; i < cfg.entries; i++) begin
      ts.push_back(env.dir_txn(1'b1, i % nstr, 4, 1'b0));
      ts[i].hold = 1'b1;
      env.send(ts[i]);
    end
    wait_driver();
    release_all(ts);
    while (!env.net.idle()) env.step();
    env.step(20);
    env.sink.ready_mode = 1;
    count_events(1, cfg.entries, first, last);
    rate("rob_b_per_cycle", cfg.entries, first, last, 1.0, "B/cycle");
    env.wait_idle();

    // Split writes: B-queue entries (internal parts and B) per cycle, as retire_b pulses, with
    // bready high and the write responses back to back on net_in in allocation order
    ts.delete();
    env.sink.ready_mode = 1;
    cfg.net_fifo        = 1'b1;
    cfg.vc_switch_pct   = 50;
    for (int unsigned i = 0; i < cfg.entries / 4; i++) begin
      ts.push_back(env.dir_txn(1'b1, i % nstr, 64, 1'b0, '{16, 16, 16, 16}));
      ts[i].hold = 1'b1;
      env.send(ts[i]);
    end
    wait_driver();
    env.step(5);
    env.net.first_flit_cycle = -1;
    release_all(ts);
    count_events(2, cfg.entries, first, last);
    f_first = env.net.first_flit_cycle;
    rate("rob_b_queue_entries_per_cycle", cfg.entries, first, last, 1.0, "entries/cycle");
    measure("rob_first_wrsp_to_first_retire_b", first - f_first, 5);
    cfg.net_fifo = 1'b0;
    env.wait_idle();
  endtask
endclass
