// reset_traffic: reset in the middle of traffic, several times: with packets half sent on both
// VCs, R and B output queues full behind a stall, local DECERR writes waiting for lerr_valid and
// the buffer full. After each reset every slot must be free and slot 0 offered in the first
// cycle with rst low, with no output valid; the models start empty. After the last reset, a
// clean random run must complete with every check passing.
class bsn_rob_tb_test_reset_traffic extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "reset_traffic");
  endfunction

  virtual function void configure();
    cfg.num_txns       = 600;
    cfg.num_ids        = cfg.streams + 2;
    cfg.decerr_pct     = 10;
    cfg.lerr_delay_max = 200;
    cfg.rsp_delay_max  = 100;
    cfg.max_cycles     = 2000000;
  endfunction

  virtual task body();
    for (int r = 0; r < 8; r++) begin
      env.send_random(cfg.num_txns / 2);
      env.step($urandom_range(1500, 200));
      if (r % 2 == 1) begin
        // stall R and B so that the output queues fill before the reset
        env.sink.ready_mode = 2;
        env.step($urandom_range(200, 50));
      end
      tb_info($sformatf(
              "reset %0d: %0d slots busy, %0d transactions not yet allocated",
              r,
              env.sb.busy_slots,
              env.drv.pending()
              ));
      env.reset($urandom_range(6, 1));
      env.sink.ready_mode = 0;
    end
    env.send_random(cfg.num_txns);
  endtask
endclass
