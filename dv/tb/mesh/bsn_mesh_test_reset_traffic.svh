// reset_traffic: reset of the whole mesh in the middle of random traffic with backpressure, then
// clean random traffic must pass every check, with every NI credit back after the drain.
class bsn_mesh_test_reset_traffic extends bsn_mesh_test;
  int unsigned rounds = 3;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    cfg         = env.new_cfg();
    cfg.len_max = 8;
    for (int r = 0; r < rounds; r++) begin
      set_backpressure(2);
      queue_random(30, cfg);
      env.wait_cycles($urandom_range(400, 60));
      $display("reset_traffic: reset in cycle %0d with %0d packets outstanding", env.cycle,
               env.sb.outstanding());
      env.reset($urandom_range(6, 1));
      set_backpressure(r % 2);
      queue_random(20, cfg);
      env.drain(30000);
      env.check_idle_credits();
    end
  endtask
endclass
