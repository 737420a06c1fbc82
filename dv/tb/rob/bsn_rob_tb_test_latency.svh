// latency: zero-load latencies of the specification's latency table, each from an idle unit
// with rready and bready high and no other traffic: read response head flit on net_in to the
// first rvalid (bypass), local DECERR read allocation to the first rvalid, write response flit
// to bvalid, lerr_valid to bvalid, handshake of a slot's last beat (B) to its retire pulse,
// retirement to the slot being offered again, allocation to the next offer, the response of an
// internal (not last) part of a split write to its retire_b with bready low, and the R cycles of
// a stream whose beats miss the bypass. Each figure is the worst over several runs (both VCs,
// several lengths) and fails above its specified value.
class bsn_rob_tb_test_latency extends bsn_rob_tb_test;
  longint head_to_r = 0;
  longint decerr_to_r = 0;
  longint wrsp_to_b = 0;
  longint lerr_to_b = 0;
  longint r_to_retire = 0;
  longint b_to_retire = 0;
  longint retire_to_offer = 0;
  longint alloc_to_offer = 0;
  longint miss_extra = 0;
  longint miss_to_r = 0;
  longint wpart_to_retire = 0;

  function new(bsn_rob_tb_env env);
    super.new(env, "latency");
  endfunction

  virtual function void configure();
    cfg.alloc_gap_pct  = 0;
    cfg.net_gap_pct    = 0;
    cfg.vc_switch_pct  = 0;
    cfg.max_pkts       = 1;
    cfg.lerr_delay_max = 1;
    cfg.max_active     = 1;
    cfg.max_cycles     = 100000;
  endfunction

  function void upd(ref longint worst, input longint v);
    if (v > worst) worst = v;
  endfunction

  // One transaction alone in the unit; returns when it has retired.
  task one(bsn_rob_tb_txn t, bit use_vc3);
    longint rc;
    env.net.last_vc = use_vc3 ? 1 : 0;
    env.step(10);
    t.hold = 1'b1;
    env.send(t);
    wait_allocated(t);
    // allocation in cycle a: first later cycle whose offer names another slot
    do
      env.step();
    while (env.s.free_valid && env.s.free_slot == t.parts[0].slot &&
           env.cycle < t.parts[0].alloc_cycle + 10);
    upd(alloc_to_offer, env.cycle - t.parts[0].alloc_cycle);
    env.step(10);
    env.net.release_txn(t, env.cycle + 1, 0);
    wait_done(t);
    wait_retired(t);
    rc = t.parts[0].retire_cycle;
    if (!t.write) begin
      if (t.decerr) upd(decerr_to_r, t.first_rvalid_cycle - t.parts[0].alloc_cycle);
      else upd(head_to_r, t.first_rvalid_cycle - t.parts[0].head0_cycle);
      upd(r_to_retire, rc - t.parts[0].last_hs_cycle);
    end else begin
      if (t.decerr) upd(lerr_to_b, t.first_bvalid_cycle - t.parts[0].done_cycle);
      else upd(wrsp_to_b, t.first_bvalid_cycle - t.parts[0].done_cycle);
      upd(b_to_retire, rc - t.b_cycle);
    end
    // the retired slot is the lowest free one again: first cycle that offers it
    while (t.parts[0].reoffer_cycle < 0 && env.cycle < rc + 10) env.step();
    upd(retire_to_offer, (t.parts[0].reoffer_cycle < 0) ? 10 : t.parts[0].reoffer_cycle - rc);
  endtask

  // Internal part of a split write with bready low: its response flit in cycle t makes it the
  // head of the B output queue in t+4 (as a B entry would give bvalid), it leaves without a
  // handshake in that cycle and retire_b pulses in t+5.
  task internal_part(bit use_vc3);
    bsn_rob_tb_txn t;
    longint        lim;
    t               = env.dir_txn(1'b1, 4, 8, 1'b0, '{4, 4});
    t.hold          = 1'b1;
    env.net.last_vc = use_vc3 ? 1 : 0;
    env.step(10);
    env.sink.ready_mode = 2;
    env.send(t);
    wait_allocated(t);
    env.step(5);
    env.net.release_pkt(t.parts[0], 0, env.cycle + 1);
    lim = env.cycle + 40;
    while (!t.parts[0].retired && env.cycle < lim) env.step();
    if (!t.parts[0].retired) begin
      tb_error("internal part of a split write not retired within 40 cycles while bready was low");
      upd(wpart_to_retire, 40);
    end else begin
      upd(wpart_to_retire, t.parts[0].retire_cycle - t.parts[0].done_cycle);
    end
    env.sink.ready_mode = 1;
    env.net.release_pkt(t.parts[1], 0, env.cycle + 1);
    wait_done(t);
    wait_retired(t);
  endtask

  // Fastest R cycles of the beats of one stream (arrival cycles arr, in release order, the
  // first beat's slot at the head of its stream, rready high) that the specified release
  // pipeline allows: one release decision per cycle; a beat in the RAM (written the cycle after
  // its arrival, readable from the cycle after that) is read in cycle t and valid on R in t+2;
  // a beat in the ingress register (the cycle after its arrival) takes the bypass in t and is
  // valid on R in t+1, only if no RAM read was issued in t-1.
  function void spec_fastest(longint arr[$], output longint r[$]);
    longint t;
    bit     ram_prev;
    bit     ram_now;
    int     k;
    r.delete();
    t        = arr[0] + 1;
    ram_prev = 1'b0;
    k        = 0;
    while (k < arr.size()) begin
      ram_now = 1'b0;
      if (t >= arr[k] + 2) begin
        r.push_back(t + 2);
        ram_now = 1'b1;
        k++;
      end else if (t == arr[k] + 1 && !ram_prev) begin
        r.push_back(t + 1);
        k++;
      end
      ram_prev = ram_now;
      t++;
    end
  endfunction

  // A missed bypass. Slot h (one beat) and then slot a (16 beats) of one ID; beats 0..3 of a
  // arrive first and wait in the RAM; then h's response, and d cycles after h's head flit the
  // packet with a's beats 4..15, back to back. Once h has gone, a streams beats 0..3 from the RAM
  // and takes beats 4.. from the bypass or, where a beat comes in the cycle after a RAM read,
  // from the RAM. The R cycles must not be later than spec_fastest().
  task bypass_miss(int unsigned d);
    bsn_rob_tb_txn h;
    bsn_rob_tb_txn a;
    longint        t0;
    longint        arr[$];
    longint        r  [$];
    h      = env.dir_txn(1'b0, 5, 1, 1'b0);
    a      = env.dir_txn(1'b0, 5, 16, 1'b0);
    h.hold = 1'b1;
    a.hold = 1'b1;
    a.parts[0].cuts.push_back(4);
    env.step(10);
    env.send(h);
    env.send(a);
    wait_allocated(a);
    env.net.release_pkt(a.parts[0], 0, env.cycle + 1);
    while (a.parts[0].beat_cycle[3] < 0) env.step();
    env.step(5);
    t0 = env.cycle + 1;
    env.net.release_txn(h, t0, 0);
    env.net.release_pkt(a.parts[0], 4, t0 + d);
    wait_done(a);
    wait_retired(a);
    arr.push_back(h.parts[0].beat_cycle[0]);
    for (int unsigned k = 0; k < 16; k++) arr.push_back(a.parts[0].beat_cycle[k]);
    spec_fastest(arr, r);
    for (int unsigned k = 0; k < 16; k++) upd(miss_extra, a.parts[0].r_cycle[k] - r[k+1]);
    upd(miss_extra, h.parts[0].r_cycle[0] - r[0]);
    if (a.parts[0].r_cycle[4] > a.parts[0].r_cycle[3] + 1) begin
      upd(miss_to_r, a.parts[0].r_cycle[4] - a.parts[0].beat_cycle[4]);
    end
    if ($test$plusargs("trace_bypass")) begin
      for (int unsigned k = 0; k < 17; k++) begin
        $display("TRACE d=%0d beat %0d: arrival %0d R %0d fastest %0d", d, k, arr[k],
                 (k == 0) ? h.parts[0].r_cycle[0] : a.parts[0].r_cycle[k-1], r[k]);
      end
    end
  endtask

  virtual task body();
    env.sink.ready_mode = 1;
    for (int i = 0; i < 2; i++) begin
      one(env.dir_txn(1'b0, 1, 1, 1'b0), i[0]);
      one(env.dir_txn(1'b0, 2, 4, 1'b0), i[0]);
      one(env.dir_txn(1'b0, 3, 16, 1'b0), i[0]);
      one(env.dir_txn(1'b0, 1, 8, 1'b1), i[0]);
      one(env.dir_txn(1'b1, 2, 4, 1'b0), i[0]);
      one(env.dir_txn(1'b1, 3, 1, 1'b1), i[0]);
    end
    internal_part(1'b0);
    internal_part(1'b1);
    env.sink.ready_mode = 1;
    for (int unsigned d = 2; d < 12; d++) bypass_miss(d);
    measure("rob_head_to_first_r", head_to_r, 3);
    measure("rob_decerr_alloc_to_first_r", decerr_to_r, 3);
    measure("rob_wrsp_to_bvalid", wrsp_to_b, 4);
    measure("rob_lerr_to_bvalid", lerr_to_b, 3);
    measure("rob_last_r_to_retire", r_to_retire, 1);
    measure("rob_b_to_retire", b_to_retire, 1);
    measure("rob_retire_to_offer", retire_to_offer, 1);
    measure("rob_alloc_to_next_offer", alloc_to_offer, 1);
    measure("rob_wpart_rsp_to_retire_b", wpart_to_retire, 5);
    measure("rob_missed_bypass_beat_to_r", miss_to_r, 4);
    measure("rob_stream_beats_after_fastest_allowed", miss_extra, 0);
  endtask
endclass
