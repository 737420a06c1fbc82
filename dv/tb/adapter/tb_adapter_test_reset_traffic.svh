// Test reset_traffic: random traffic with backpressure, interrupted four times by a reset of
// both domains (asserted together in the middle of bursts, held for 4 to 12 cycles of the slower
// clock, 4 being the specification's minimum), then
// random traffic again to completion. After each reset the adapter must be empty: no stale beat
// or response may appear, and every burst issued afterwards must complete correctly (bytes that
// were being written at the reset are not checked).
class tb_adapter_test_reset_traffic extends tb_adapter_test;
  function new(tb_adapter_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    cfg.n_txn           = 400;
    cfg.max_outstanding = 16;
  endfunction

  virtual task body();
    for (int r = 0; r < 4; r++) begin
      env.stop_gen = 1'b0;
      fork
        env.run_traffic(100_000);
      join_none
      repeat ($urandom_range(300, 1500)) @(posedge env.acvif.clk);
      env.stop_gen = 1'b1;
      env.do_reset($urandom_range(4, 12));
      wait (env.gen_running == 1'b0);
    end
    env.stop_gen = 1'b0;
    env.run_traffic(cfg.n_txn);
    env.wait_idle();
  endtask

  virtual function void check();
    require(env.n_resets == 4, "four resets");
  endfunction
endclass
