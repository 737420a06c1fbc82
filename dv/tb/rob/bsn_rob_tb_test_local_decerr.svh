// local_decerr: locally answered decode errors. Directed: on one ID, a read held in the network,
// then DECERR reads and normal reads behind it (the DECERR beats must wait for the older read,
// then come as len+1 beats of DECERR with zero data); the same with writes (lerr_valid soon,
// the B waits for the older write); split transactions with one DECERR part in the middle.
// Then random traffic with 40 percent DECERR transactions, DECERR parts and lerr delays of up
// to 100 cycles on a few IDs, so DECERR and network slots alternate within streams.
class bsn_rob_tb_test_local_decerr extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "local_decerr");
  endfunction

  virtual function void configure();
    cfg.num_txns        = 2000;
    cfg.num_ids         = 4;
    cfg.write_pct       = 50;
    cfg.max_beats       = 40;
    cfg.decerr_pct      = 40;
    cfg.part_decerr_pct = 15;
    cfg.lerr_delay_max  = 100;
    cfg.rsp_delay_max   = 150;
    cfg.max_cycles      = 2000000;
  endfunction

  task directed(bit write, int unsigned id);
    bsn_rob_tb_txn held;
    bsn_rob_tb_txn d1;
    bsn_rob_tb_txn n2;
    bsn_rob_tb_txn d2;
    bsn_rob_tb_txn mix;
    held                = env.dir_txn(write, id, 20, 1'b0);
    held.hold           = 1'b1;
    d1                  = env.dir_txn(write, id, 5, 1'b1);
    n2                  = env.dir_txn(write, id, 3, 1'b0);
    d2                  = env.dir_txn(write, id, 33, 1'b1);
    mix                 = env.dir_txn(write, id, 40, 1'b0, '{16, 16, 8});
    mix.parts[1].decerr = 1'b1;
    env.send(held);
    env.send(d1);
    env.send(n2);
    env.send(d2);
    env.send(mix);
    // all allocated, or the buffer full behind the held transaction (small configurations)
    while (env.drv.pending() > 0 && env.s.free_valid) env.step();
    env.step(150);
    if (d1.done || n2.done || d2.done || mix.done) begin
      tb_error(
          $sformatf(
          "ID %0d: a younger %s completed before the held one", id, str_if(write, "write", "read")
          ));
    end
    env.net.release_txn(held, env.cycle + 1, 20);
    wait_done(mix);
  endtask

  virtual task body();
    cfg.lerr_delay_max = 3;
    directed(1'b0, 1);
    directed(1'b1, 2);
    directed(1'b0, 0);
    directed(1'b1, 0);
    env.wait_idle();
    tb_info("directed phase done");
    cfg.lerr_delay_max = 100;
    env.send_random(cfg.num_txns);
  endtask
endclass
