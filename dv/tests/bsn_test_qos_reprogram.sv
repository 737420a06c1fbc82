// qos_reprogram: regulator settings committed over APB while the regulated initiators' bursts
// are in flight and their W beats still arrive (VALID gaps on W, long bursts), on every
// initiator of edge-pair (the synchronous 64- and 128-bit ports and the asynchronous 32-bit
// one) and on three initiators of server-mesh (a 64-bit and two 128-bit ports, each in its own
// agent_clk domain). Each initiator steps through a list of sets (slow and fast token buckets
// per direction, outstanding limits, disabled), each commit written when the test sees at the
// port the case it is aimed at (a write burst open, a read outstanding; bounded waits), waiting
// for QOS_COMMIT to show it applied before the next. Checked: the model (bsn_qos_acct)
// finds for every commit a quiet point (no write burst open) after its write at which the old
// set holds for every admission before and the new one for every admission after (bytes of
// every run of admissions against depth + rate * T, outstanding limits); every beat reaches
// its target and its initiator once (scoreboard, target checks, memory image), the AXI rules
// hold (monitors); the byte counters QOS_RD_BYTES and QOS_WR_BYTES equal the bytes the model
// saw admitted; at least one commit of each initiator was written while one of its write bursts
// was open at its port, and one while a read was outstanding.
class bsn_test_qos_reprogram extends bsn_top_test;
  int unsigned            inis           [$];
  bsn_qos_acct::qos_set_t plan           [$];
  int unsigned            n_open_w[int];
  int unsigned            n_open_r[int];
  int unsigned            n_commits[int];
  bsn_top_traffic_seq     seqs           [$];
  bit                     traffic_done;

  function new(bsn_top_env env);
    super.new("qos_reprogram", env, 40);
  endfunction

  virtual function void configure();
    foreach (env.ini[i]) begin
      env.ini[i].tim.valid_gap_pct   = 50;
      env.ini[i].tim.valid_gap_max   = 6;
      env.ini[i].tim.valid_stall_pml = 5;
    end
    if (cfg.num_ini > 3) inis = '{0, 2, 7};
    else for (int unsigned i = 0; i < cfg.num_ini; i++) inis.push_back(i);
    // Sets in turn: slow buckets, fast buckets, outstanding limits only, disabled, mixed.
    plan.push_back(bsn_qos_prog::make_set(1, 1024, 512, 1, 512, 1024, 0, 0));
    plan.push_back(bsn_qos_prog::make_set(1, 4096, 2048, 1, 2048, 2048, 4, 2));
    plan.push_back(bsn_qos_prog::make_set(0, 0, 0, 0, 0, 0, 2, 1));
    plan.push_back(bsn_qos_prog::make_set(1, 256, 256, 0, 0, 0, 0, 3));
    plan.push_back(bsn_qos_prog::make_set(0, 0, 0, 0, 0, 0, 0, 0));
    plan.push_back(bsn_qos_prog::make_set(1, 2048, 300, 1, 384, 200, 3, 0));
  endfunction

  function bit write_open(int unsigned i);
    return env.ini[i].mon.open_writes() != 0;
  endfunction

  function bit read_open(int unsigned i);
    return env.model.qos.outst[i][0] != 0;
  endfunction

  // Cycles a commit waits at most for the case it is aimed at (both cases together, then the
  // one still missing alone), and for either case once both were reached.
  localparam int unsigned WAIT_BOTH = 1500;
  localparam int unsigned WAIT_ONE = 1500;
  localparam int unsigned WAIT_ANY = 400;

  // Whether the port of initiator i shows the case a commit is aimed at: a write burst open
  // (an accepted AW with W beats still to come) when want_w is set and a read outstanding when
  // want_r is set; either of the two when any is set.
  function bit case_seen(int unsigned i, bit want_w, bit want_r, bit any);
    bit w = write_open(i);
    bit r = read_open(i);
    if (any) return w || r;
    return (w || !want_w) && (r || !want_r);
  endfunction

  // Waits, one noc_clk cycle at a time and at most max_cycles, until case_seen; seen is 1 when
  // it was: the caller then writes the commit at once.
  task wait_case(int unsigned i, bit want_w, bit want_r, bit any, int unsigned max_cycles,
                 output bit seen);
    seen = 1'b0;
    for (int unsigned c = 0; c <= max_cycles && !traffic_done && !seen; c++) begin
      seen = case_seen(i, want_w, want_r, any);
      if (!seen) noc_cycles(1);
    end
  endtask

  // Commits of initiator i while its traffic runs. Each commit is aimed at the cases not yet
  // reached: it waits for a write burst open at the port together with a read outstanding,
  // then (bounded) for the missing one alone, and is written the cycle the test sees the case,
  // so that the commit arrives while a burst's W beats still come (the quiet point is after
  // them) or while reads are in flight, whatever the fabric's response timing. Once both cases
  // were reached, commits still wait a little for either. A commit whose wait ran out is still
  // written (the accounting checks it as any other) and does not count for its case; the
  // number of commits is bounded, and check() fails when a case was never reached.
  task reprogram(int unsigned i);
    int unsigned k = 0;
    n_open_w[i]  = 0;
    n_open_r[i]  = 0;
    n_commits[i] = 0;
    noc_cycles($urandom_range(300, 100));
    while (!traffic_done && k < 2 * plan.size()) begin
      bit ok;
      bit seen;
      bit need_w;
      bit need_r;
      env.qos.wr_shadow(i, plan[k%plan.size()]);
      need_w = n_open_w[i] == 0;
      need_r = n_open_r[i] == 0;
      if (need_w || need_r) begin
        wait_case(i, 1'b1, 1'b1, 1'b0, WAIT_BOTH, seen);
        if (!seen) wait_case(i, need_w, need_r && !need_w, 1'b0, WAIT_ONE, seen);
        if (!seen && need_w && need_r) wait_case(i, 1'b0, 1'b1, 1'b0, WAIT_ONE, seen);
        if (!seen)
          bsn_tb_log::info(name, $sformatf(
                           "initiator %0d: commit %0d written without the case it waited for",
                           i,
                           n_commits[i] + 1
                           ));
      end else begin
        wait_case(i, 1'b0, 1'b0, 1'b1, WAIT_ANY, seen);
      end
      if (write_open(i)) n_open_w[i]++;
      if (read_open(i)) n_open_r[i]++;
      env.qos.commit(i, plan[k%plan.size()]);
      n_commits[i]++;
      env.qos.wait_applied(i, ok, 2000);
      if (!ok) break;
      k++;
      noc_cycles($urandom_range(1500, 400));
    end
  endtask

  virtual task body();
    env.qos.measure_periods(env.ini_cif);
    foreach (inis[k]) begin
      bsn_top_traffic_seq s = env.traffic(inis[k], txns);
      s.write_pct      = 50;
      s.max_out        = 8;
      s.gap_max        = 2;
      s.proto.long_pct = 30;
      s.proto.id_hi    = 3;
      seqs.push_back(s);
    end
    traffic_done = 1'b0;
    fork
      begin
        run_seqs(seqs);
        traffic_done = 1'b1;
      end
    join_none
    foreach (inis[k]) begin
      automatic int unsigned i = inis[k];
      fork
        reprogram(i);
      join_none
    end
    while (!traffic_done) noc_cycles(1);
    // Let the last commit apply, then read the byte counters once everything completed.
    env.wait_idle();
    noc_cycles(400);
    check_counters();
  endtask

  virtual function void check();
    foreach (inis[k]) begin
      int unsigned i = inis[k];
      bsn_tb_log::info(name, $sformatf(
                       "initiator %0d: %0d commits, %0d with a write burst open, %0d with %s",
                       i,
                       n_commits[i],
                       n_open_w[i],
                       n_open_r[i],
                       "reads outstanding"
                       ));
      if (n_commits[i] < 2 || n_open_w[i] == 0 || n_open_r[i] == 0)
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: %0d commits, %0d during a write burst, %0d %s",
                          i,
                          n_commits[i],
                          n_open_w[i],
                          n_open_r[i],
                          "during reads: the race was not exercised"
                          ));
    end
    $display("MEASURE make test, top test %s: %0d commits checked, %0d runs of admissions", name,
             env.model.qos.split_idx.num() == 0 ? 0 : count_splits(), env.model.qos.n_runs_checked);
  endfunction

  function int unsigned count_splits();
    int unsigned n = 0;
    foreach (env.model.qos.split_idx[i]) n += env.model.qos.split_idx[i].size();
    return n;
  endfunction

  // Byte counters against the model's admitted bytes, once everything has completed.
  task check_counters();
    foreach (inis[k]) begin
      int unsigned        i = inis[k];
      bit          [31:0] rb;
      bit          [31:0] wb;
      env.qos.rd(i, bsn_qos_prog::QOS_RD_BYTES, rb);
      env.qos.rd(i, bsn_qos_prog::QOS_WR_BYTES, wb);
      bsn_tb_log::info(name, $sformatf(
                       "initiator %0d: counters read %0d write %0d bytes, model %0d / %0d",
                       i,
                       rb,
                       wb,
                       env.model.qos.bytes[i][0],
                       env.model.qos.bytes[i][1]
                       ));
      if (longint'(rb) != env.model.qos.bytes[i][0] || longint'(wb) != env.model.qos.bytes[i][1])
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: QOS_RD_BYTES %0d / QOS_WR_BYTES %0d, model %0d / %0d",
                          i,
                          rb,
                          wb,
                          env.model.qos.bytes[i][0],
                          env.model.qos.bytes[i][1]
                          ));
    end
  endtask
endclass
