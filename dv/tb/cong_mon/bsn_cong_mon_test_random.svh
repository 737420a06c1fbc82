// random: random credit traffic on every configuration, checked cycle by cycle against the
// model, in phases of different load: zero-load-like delays, moderate and heavy backpressure,
// long holds that saturate the interval (and some past 1024 cycles), with the base changed at
// random. +cycles=N sets the cycles per phase. At the end every case of the specification must
// have occurred: take and return in one cycle with a full stamp queue, credits returned out of
// VC order, a full stamp queue, a saturated interval, a non-zero value and a timestamp wrap.
class bsn_cong_mon_test_random extends bsn_cong_mon_test;
  int unsigned phase_cycles = 3000;

  function new(bsn_cong_agent agents[$]);
    super.new(agents);
  endfunction

  // Load phase k on agent a.
  static function void set_phase(bsn_cong_agent a, int unsigned k);
    a.long_pct = 0;
    a.base_pct = 2;
    case (k % 5)
      0: begin
        a.take_pct  = 30;
        a.delay_min = 4;
        a.delay_max = 5;
        a.base_max  = 6;
      end
      1: begin
        a.take_pct  = 60;
        a.delay_min = 2;
        a.delay_max = 20;
        a.base_max  = 16;
      end
      2: begin
        a.take_pct  = 90;
        a.delay_min = 10;
        a.delay_max = 80;
        a.base_max  = 60;
      end
      3: begin
        a.take_pct  = 40;
        a.delay_min = 150;
        a.delay_max = 400;
        a.base_max  = 255;
      end
      default: begin
        a.take_pct  = 70;
        a.delay_min = 1;
        a.delay_max = 6;
        a.long_pct  = 3;
        a.long_min  = 200;
        a.long_max  = 1100;
        a.base_max  = 40;
      end
    endcase
  endfunction

  virtual task run();
    void'($value$plusargs("cycles=%d", phase_cycles));
    foreach (agents[i]) begin
      fork
        automatic int k = i;
        run_one(agents[k]);
      join_none
    end
    wait fork;
  endtask

  task run_one(bsn_cong_agent a);
    a.rand_on = 1'b1;
    for (int unsigned k = 0; k < 10; k++) begin
      set_phase(a, k);
      a.wait_cycles(phase_cycles);
    end
    settle(a, 8);
    a.rand_on = 1'b0;
    report(a);
  endtask

  static function void report(bsn_cong_agent a);
    bsn_cong_ref m;
    m = a.ref_m;
    $display("%s: %0d cycles checked, %0d credits returned, %0d saturated, %0d past 1024,", a.name,
             a.n_checks, m.n_ret, m.n_sat, a.n_alias);
    $display("%s: %0d out of VC order, %0d take and return at a full queue, max value %0d", a.name,
             m.n_out_of_order, m.n_take_ret_full, a.max_value);
    if (m.n_take_ret_full == 0) a.fail("no take and return in one cycle at a full stamp queue");
    if (m.n_out_of_order == 0) a.fail("no credit returned out of VC order");
    if (m.n_full == 0) a.fail("no full stamp queue");
    if (m.n_sat == 0) a.fail("no saturated interval");
    if (a.n_nonzero == 0) a.fail("cong_value never non-zero");
    if (a.n_checks < (1 << CONG_TS_W)) a.fail("timestamp never wrapped");
  endfunction
endclass
