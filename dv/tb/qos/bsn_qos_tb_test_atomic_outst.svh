// bsn_qos_tb_test_atomic_outst: outstanding limits with AXI5 atomics that return R. Regulator
// document, outstanding limit: the read count runs from the AR handshake on dn to the RLAST
// handshake on up; an atomic is one transaction of the write direction, also when it returns R
// beats, and ends at its B. Part 1: read limit 1 (no write limit, buckets off); three
// AtomicLoad transactions, each completing (R and B), then six single-beat reads and six
// single-beat writes: every one completes, the reads one at a time. Part 2: read limit 2 and
// write limit 3 under a random mix of reads, writes and atomics of all four kinds with a slow
// subordinate: the model's counts never exceed the limits, both limits are reached and
// everything completes. Atomic IDs are unique among outstanding transactions (AXI5): atomics
// take IDs 0x80 to 0xff, once each; other requests IDs below 0x80.
class bsn_qos_tb_test_atomic_outst extends bsn_qos_tb_test;
  // AWATOP codes (AXI5): AtomicStore ADD, AtomicLoad ADD, AtomicSwap, AtomicCompare.
  localparam bit [5:0] ATOP_STORE_ADD = 6'b01_0000;
  localparam bit [5:0] ATOP_LOAD_ADD = 6'b10_0000;
  localparam bit [5:0] ATOP_SWAP = 6'b11_0000;
  localparam bit [5:0] ATOP_COMPARE = 6'b11_0001;
  // Agent cycles allowed for the traffic of one part to finish.
  localparam int unsigned PART1_CYCLES = 20000;
  localparam int unsigned PART2_CYCLES = 200000;

  int unsigned amo_id_next;
  int unsigned amo_r_sent;

  function new(bsn_qos_tb_env env);
    super.new(env, "atomic_outst");
  endfunction

  virtual function void configure();
    env.sub.lat_min = 10;
    env.sub.lat_max = 40;
  endfunction

  // One single-transfer atomic (AWLEN 0, at most 8 bytes) with the next unused atomic ID.
  function bsn_qos_tb_txn new_atomic(bit [5:0] atop);
    bsn_qos_tb_txn t;
    int unsigned   size_max;
    size_max = (env.max_size < 3) ? env.max_size : 3;
    t        = env.new_txn(1'b1, 0, 0, size_max);
    t.set_len(0, t.req.size, env.bus_bytes);
    t.req.burst = 2'b01;
    t.req.id    = 8'(8'h80 + amo_id_next);
    t.atop      = atop;
    amo_id_next++;
    if (atop[5]) amo_r_sent++;
    return t;
  endfunction

  // A read or write of the mix, with an ID below the atomics'.
  function bsn_qos_tb_txn new_plain(bit is_wr, int unsigned len_max);
    bsn_qos_tb_txn t;
    t           = env.new_txn(is_wr, len_max, 0, env.max_size);
    t.req.id[7] = 1'b0;
    return t;
  endfunction

  // Wait until every request sent has completed at both ports and in the model, within a bound.
  task wait_done(int unsigned max_cycles, string what);
    int unsigned n;
    n = 0;
    while ((env.mgr.pending() != 0 || env.sub.busy() != 0 || env.model.in_flight() != 0) &&
           n < max_cycles) begin
      @(posedge env.tif.agent_clk);
      n++;
    end
    if (n == max_cycles)
      tb_error($sformatf(
               {
                 "%s: not finished after %0d agent cycles (%0d requests at the manager, %0d ",
                 "reads, %0d writes outstanding in the model)"
               },
               what,
               max_cycles,
               env.mgr.pending(),
               env.model.outst[0],
               env.model.outst[1]
               ));
    else measure($sformatf("%s: finished in %0d agent cycles", what, n));
  endtask

  task part1();
    qos_cfg_t s;
    s = env.set_of(env.dir_set(0, 0, 0, 8'd1, 0, 0), env.dir_set(0, 0, 0, 8'd0, 0, 0));
    env.drv.commit_wait(s);
    env.wait_agent(50);
    for (int i = 0; i < 3; i++) begin
      env.mgr.send(new_atomic(ATOP_LOAD_ADD));
      wait_done(PART1_CYCLES, $sformatf("AtomicLoad %0d", i));
    end
    env.model.outst_max[0] = 0;
    for (int i = 0; i < 6; i++) begin
      bsn_qos_tb_txn t;
      t = new_plain(1'b0, 0);
      env.mgr.send(t);
      t = new_plain(1'b1, 0);
      env.mgr.send(t);
    end
    wait_done(PART1_CYCLES, "six reads and six writes after three AtomicLoads, read limit 1");
    if (env.model.outst_max[0] != 1)
      tb_error($sformatf("read limit 1: most reads outstanding %0d", env.model.outst_max[0]));
  endtask

  task part2();
    qos_cfg_t    s;
    int unsigned n_amo;
    s = env.set_of(env.dir_set(0, 0, 0, 8'd2, 0, 0), env.dir_set(0, 0, 0, 8'd3, 0, 0));
    env.drv.commit_wait(s);
    env.wait_agent(50);
    env.model.outst_max[0] = 0;
    env.model.outst_max[1] = 0;
    n_amo                  = 0;
    for (int i = 0; i < 400; i++) begin
      int unsigned pick;
      while (env.mgr.ar_q.size() >= 4 || env.mgr.aw_q.size() >= 4) @(posedge env.tif.agent_clk);
      pick = $urandom_range(99);
      if (pick < 40) env.mgr.send(new_plain(1'b0, 3));
      else if (pick < 70 || amo_id_next >= 128) env.mgr.send(new_plain(1'b1, 3));
      else begin
        bit [5:0] atop;
        case ($urandom_range(
            3
        ))
          0: atop = ATOP_STORE_ADD;
          1: atop = ATOP_LOAD_ADD;
          2: atop = ATOP_SWAP;
          default: atop = ATOP_COMPARE;
        endcase
        env.mgr.send(new_atomic(atop));
        n_amo++;
      end
    end
    wait_done(PART2_CYCLES, $sformatf("random mix with %0d atomics, limits read 2, write 3", n_amo
              ));
    measure($sformatf(
            "most outstanding read %0d, write %0d; atomic R bursts %0d of %0d",
            env.model.outst_max[0],
            env.model.outst_max[1],
            env.model.n_amo_r,
            amo_r_sent
            ));
    if (env.model.outst_max[0] != 2)
      tb_error($sformatf("read limit 2 never reached (most %0d)", env.model.outst_max[0]));
    if (env.model.outst_max[1] != 3)
      tb_error($sformatf("write limit 3 never reached (most %0d)", env.model.outst_max[1]));
    if (env.model.n_amo_r != amo_r_sent)
      tb_error(
          $sformatf(
          "%0d atomic R bursts seen for %0d atomics that return R", env.model.n_amo_r, amo_r_sent));
  endtask

  task body();
    amo_id_next = 0;
    amo_r_sent  = 0;
    part1();
    part2();
  endtask
endclass
