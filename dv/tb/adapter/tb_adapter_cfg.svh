// Configuration of one adapter test: widths and clocks of the build, and the traffic and timing
// knobs that each test sets before the run.
class tb_adapter_cfg;
  // Build (from the top's parameters).
  int unsigned agent_bytes;
  int unsigned ni_bytes;
  bit sync;
  int unsigned agent_period_ps;
  int unsigned noc_period_ps;

  // Traffic: number of agent bursts and their mix.
  int unsigned n_txn = 1000;
  int unsigned write_pct = 50;
  int unsigned incr_weight = 70;
  int unsigned wrap_weight = 15;
  int unsigned fixed_weight = 15;
  int unsigned narrow_pct = 30;  // size below the agent width
  int unsigned full_size_only = 0;  // 1: every burst at the agent width
  int unsigned long_pct = 10;  // INCR length drawn from 128..256 beats
  int unsigned max256_pct = 0;  // INCR bursts of exactly 256 beats
  int unsigned max_short_len = 15;  // other INCR lengths: 1..max_short_len+1 beats
  int fixed_len = -1;  // >= 0: every INCR burst has this len (beats - 1)
  int max_size = -1;  // >= 0: no burst size above this (log2 of bytes per beat)
  int unsigned unaligned_pct = 30;
  int unsigned modifiable_pct = 70;  // AxCACHE[1] set
  int unsigned lock_pct = 3;  // exclusive accesses
  int unsigned n_ids = 8;
  int unsigned full_strb_pct = 50;  // all addressed lanes strobed, else a random subset
  int unsigned regions[$];  // address regions (tb_adapter_errmap) to draw from
  int unsigned max_outstanding = 12;  // agent bursts generated and not completed, per direction

  // Agent-side timing (percent of cycles).
  int unsigned agent_valid_pct = 70;
  int unsigned agent_bready_pct = 70;
  int unsigned agent_rready_pct = 70;

  // NI-side subordinate timing.
  int unsigned sub_awready_pct = 70;
  int unsigned sub_wready_pct = 70;
  int unsigned sub_arready_pct = 70;
  int unsigned sub_rvalid_pct = 70;
  int unsigned sub_bvalid_pct = 70;
  int unsigned sub_min_delay = 0;  // noc cycles from request (or last W) to response
  int unsigned sub_max_delay = 20;
  int unsigned interleave_pct = 30;  // R beats switch ID between beats

  // Run limits.
  longint unsigned watchdog_cycles = 3_000_000;  // agent_clk cycles for the whole test

  function new();
    for (int unsigned r = 0; r < tb_adapter_errmap::NumOkRegions; r++) regions.push_back(r);
  endfunction

  function void all_ready();
    agent_valid_pct  = 100;
    agent_bready_pct = 100;
    agent_rready_pct = 100;
    sub_awready_pct  = 100;
    sub_wready_pct   = 100;
    sub_arready_pct  = 100;
    sub_rvalid_pct   = 100;
    sub_bvalid_pct   = 100;
    sub_min_delay    = 0;
    sub_max_delay    = 0;
    interleave_pct   = 0;
  endfunction

  function string str();
    return $sformatf(
        "AGENT_W=%0d NI_W=%0d SYNC=%0d agent %0d ps, noc %0d ps",
        agent_bytes * 8,
        ni_bytes * 8,
        sync,
        agent_period_ps,
        noc_period_ps
    );
  endfunction
endclass
