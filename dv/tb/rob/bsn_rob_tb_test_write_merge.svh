// write_merge: split writes (up to 256 beats, so up to 16 parts) whose parts return mixed codes
// (network OKAY, EXOKAY, SLVERR, DECERR and local DECERR parts), answered out of order. Phases
// with every part EXOKAY, and with EXOKAY and OKAY only, make the merge identity and its
// EXOKAY rule visible. Every merged outcome must have been seen at least once.
class bsn_rob_tb_test_write_merge extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "write_merge");
  endfunction

  virtual function void configure();
    cfg.num_txns        = 1200;
    cfg.num_ids         = cfg.streams;
    cfg.write_pct       = 85;
    cfg.max_beats       = 128;
    cfg.long_pct        = 20;
    cfg.limit_split_pct = 50;
    cfg.decerr_pct      = 3;
    cfg.part_decerr_pct = 5;
    cfg.wresp_w         = '{40, 30, 20, 10};
    cfg.rsp_delay_max   = 200;
    cfg.max_cycles      = 3000000;
  endfunction

  virtual task body();
    env.send_random(cfg.num_txns);
    env.wait_idle();
    tb_info("mixed-code phase done");
    cfg.wresp_w         = '{0, 1, 0, 0};
    cfg.part_decerr_pct = 0;
    cfg.decerr_pct      = 0;
    env.send_random(cfg.num_txns / 4);
    env.wait_idle();
    tb_info("EXOKAY phase done");
    cfg.wresp_w = '{1, 3, 0, 0};
    env.send_random(cfg.num_txns / 4);
    env.wait_idle();
    for (int i = 0; i < 4; i++) begin
      if (env.sb.b_code_cnt[i] == 0) begin
        tb_error($sformatf("no write transaction merged to %s", resp_name(2'(i))));
      end
    end
  endtask
endclass
