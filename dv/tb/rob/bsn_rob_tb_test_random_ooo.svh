// random_ooo: long random out-of-order run. Reads and writes over more IDs than ID-tracker
// slots, bursts up to 256 beats split into parts, local DECERR transactions and single DECERR
// parts, read slots answered in up to four packets in random order on both VCs, response delays
// up to 300 cycles, random R/B backpressure. Then a phase at saturation (no gaps, ready high),
// and a phase with two IDs only, so that long same-ID chains fill the buffer.
class bsn_rob_tb_test_random_ooo extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "random_ooo");
  endfunction

  virtual function void configure();
    cfg.num_txns        = 4000;
    cfg.num_ids         = 2 * cfg.streams;
    cfg.write_pct       = 40;
    cfg.max_beats       = 40;
    cfg.long_pct        = 4;
    cfg.decerr_pct      = 5;
    cfg.part_decerr_pct = 2;
    cfg.max_active      = 2;
    cfg.rsp_delay_min   = 2;
    cfg.rsp_delay_max   = 300;
    cfg.max_pkts        = 4;
    cfg.net_gap_pct     = 10;
    cfg.rready_pct      = 85;
    cfg.bready_pct      = 85;
    cfg.max_cycles      = 2000000;
  endfunction

  virtual task body();
    int unsigned n;
    n = cfg.num_txns;
    // Random phase
    env.send_random(n);
    env.wait_idle();
    tb_info("random phase done");
    // Saturation: the buffer stays full, responses back to back
    cfg.alloc_gap_pct = 0;
    cfg.net_gap_pct   = 0;
    cfg.rsp_delay_max = 60;
    cfg.rready_pct    = 100;
    cfg.bready_pct    = 100;
    cfg.max_active    = 4;
    env.send_random(n / 3);
    env.wait_idle();
    tb_info("saturation phase done");
    // Two IDs: long chains of one ID, responses far out of order
    cfg.num_ids       = 2;
    cfg.rsp_delay_max = 400;
    cfg.rready_pct    = 70;
    cfg.bready_pct    = 70;
    env.send_random(n / 3);
  endtask
endclass
