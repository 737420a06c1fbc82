// same_id_reversed: two transactions A then B of one AXI ID, as to two targets, whose responses
// return reversed (all of B first, then A), while the buffer is full or one slot short of full:
// filler reads and writes of other IDs hold the remaining slots with their responses held. In
// the full rounds a filler is then completed, its slot is reused at once by a third transaction
// C of the same ID whose response arrives before A's (expected order A, B, C), and R or B is
// stalled while A completes so that B and C wait in the buffer. Reads and writes, single and
// split transactions, random part sizes.
class bsn_rob_tb_test_same_id_reversed extends bsn_rob_tb_test;
  int unsigned rounds = 40;

  function new(bsn_rob_tb_env env);
    super.new(env, "same_id_reversed");
  endfunction

  virtual function void configure();
    cfg.max_active    = 1;
    cfg.alloc_gap_pct = 0;
    cfg.rsp_delay_min = 1;
    cfg.rsp_delay_max = 4;
    cfg.max_pkts      = 4;
    cfg.net_gap_pct   = 5;
    cfg.rready_pct    = 90;
    cfg.bready_pct    = 90;
    cfg.max_cycles    = 1000000;
  endfunction

  function int unsigned rand_parts(int unsigned maxp, output int unsigned sizes[$]);
    int unsigned n;
    sizes.delete();
    n = $urandom_range(maxp, 1);
    for (int unsigned i = 0; i < n; i++) sizes.push_back($urandom_range(16, 1));
    return n;
  endfunction

  task one_round(int unsigned r);
    bit            full;
    bit            write;
    int unsigned   x;
    int unsigned   nf_ids;
    int unsigned   sizes  [$];
    int unsigned   na;
    int unsigned   nb;
    int            nfill;
    bsn_rob_tb_txn a;
    bsn_rob_tb_txn b;
    bsn_rob_tb_txn c;
    bsn_rob_tb_txn fill   [$];
    int unsigned   maxp;
    full   = (r % 2 == 0);
    write  = (r % 4 == 3) || (r % 4 == 2 && $urandom_range(1, 0) == 1);
    x      = $urandom_range(cfg.id_space() - 1, 0);
    nf_ids = (cfg.streams - 1 < 3) ? cfg.streams - 1 : 3;
    maxp   = (cfg.entries >= 16) ? 3 : 2;
    a      = env.dir_txn(write, x, 1, 1'b0);
    na     = rand_parts(maxp, sizes);
    a.set_parts(sizes);
    b  = env.dir_txn(write, x, 1, 1'b0);
    nb = rand_parts(maxp, sizes);
    b.set_parts(sizes);
    a.hold = 1'b1;
    b.hold = 1'b1;
    nfill  = int'(cfg.entries) - (full ? 0 : 1) - int'(na) - int'(nb);
    for (int i = 0; i < nfill; i++) begin
      bsn_rob_tb_txn f;
      f = env.dir_txn($urandom_range(1, 0), (x + 1 + i % nf_ids) % cfg.id_space(),
                      $urandom_range(16, 1), 1'b0);
      f.hold = 1'b1;
      fill.push_back(f);
      env.send(f);
    end
    env.send(a);
    env.send(b);
    wait_driver();
    env.step(2);
    if (env.sb.busy_slots != cfg.entries - (full ? 0 : 1)) begin
      tb_error($sformatf(
               "round %0d: %0d slots busy, expected %0d",
               r,
               env.sb.busy_slots,
               cfg.entries - (full ? 0 : 1)
               ));
    end
    // B's responses first, all of them
    env.net.release_txn(b, env.cycle + 1, 8);
    wait_sent(b);
    env.step($urandom_range(30, 5));
    if (b.done || b.rel_beats != 0) tb_error($sformatf("round %0d: B completed before A", r));
    if (full && nfill > 0) begin
      // Free one filler slot and reuse it at once for C of the same ID
      env.net.release_txn(fill[0], env.cycle + 1, 0);
      wait_done(fill[0]);
      wait_retired(fill[0]);
      c = env.dir_txn(write, x, $urandom_range(16, 1), 1'b0);
      env.send(c);
      wait_allocated(c);
      wait_sent(c);
      env.step(5);
      // Stall the channel of A while A completes, so B and C wait behind it
      env.sink.ready_mode = 2;
    end
    env.net.release_txn(a, env.cycle + 1, 8);
    wait_sent(a);
    env.step($urandom_range(40, 1));
    env.sink.ready_mode = 0;
    wait_done(a);
    wait_done(b);
    if (c != null) wait_done(c);
    foreach (fill[i]) env.net.release_txn(fill[i], env.cycle + 1, 40);
    env.wait_idle();
  endtask

  virtual task body();
    for (int unsigned r = 0; r < rounds; r++) one_round(r);
  endtask
endclass
