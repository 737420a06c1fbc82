// directed: congestion monitor cases of the specification, on every configuration, each checked
// cycle by cycle against the model and the main figures also checked explicitly:
// idle value zero; eight zero-load intervals of 4 read zero at the reset base and 4 at base 0;
// a change of cong_base in cycle t shows from t+1; a credit returned in cycle c shows from c+3;
// intervals saturate at 255 and the value reaches 255 at base 0; the base saturates the value at
// zero; credits returned out of VC order pair with the stamps of their own VC; take and return
// in one cycle (same VC with its stamp queue full, and two VCs); a return on a VC without a
// stamp gives no interval; an interval of 1024 cycles or more counts modulo 1024.
class bsn_cong_mon_test_directed extends bsn_cong_mon_test;
  static int unsigned n_off = 0;

  function new(bsn_cong_agent agents[$]);
    super.new(agents);
  endfunction

  // Assertions off while any agent is in its case of a return without a stamp.
  static function void assert_off();
    if (n_off++ == 0) $assertoff;
  endfunction

  static function void assert_on();
    if (--n_off == 0) $asserton;
  endfunction

  virtual task run();
    foreach (agents[i]) begin
      fork
        automatic int k = i;
        run_one(agents[k]);
      join_none
    end
    wait fork;
  endtask

  // One flit on VC v whose credit returns d cycles after it took it (d >= 1); nothing else.
  static task flit(bsn_cong_agent a, int v, int unsigned d);
    a.nxt_take[v] = 1'b1;
    a.wait_cycles(d);
    a.nxt_ret[v] = 1'b1;
    a.wait_cycles(1);
  endtask

  static function void expect_value(bsn_cong_agent a, int unsigned v, string what);
    if (int'(a.vif.cong_value) != v) begin
      a.fail($sformatf("%s: cong_value %0d, expected %0d", what, a.vif.cong_value, v));
    end
  endfunction

  // Cycles from the input change made now (visible at the next edge) to the first cycle in
  // which cong_value differs from its present value; 0 when it does not change in 10 cycles.
  static task latency_of_change(bsn_cong_agent a, output int unsigned lat);
    int unsigned v0;
    v0  = a.vif.cong_value;
    lat = 0;
    for (int unsigned k = 1; k <= 10; k++) begin
      a.wait_cycles(1);
      #0.01;
      if (int'(a.vif.cong_value) != v0 && lat == 0) lat = k;
    end
  endtask

  task run_one(bsn_cong_agent a);
    int unsigned lat;
    int          order[NUM_VCS] = '{2, 0, 3, 1};
    $display("directed %s: VC_DEPTH %0d", a.name, a.vc_depth);
    a.rand_on = 1'b0;
    a.base    = CONG_BASE_RESET;
    a.wait_cycles(4);
    #0.01;
    expect_value(a, 0, "idle");
    // Zero-load: eight intervals of 4, two VCs interleaved.
    for (int k = 0; k < CONG_WINDOW; k++) flit(a, k % 2, 4);
    a.wait_cycles(4);
    #0.01;
    expect_value(a, 0, "zero-load intervals at the reset base");
    // Base change in cycle t: the value follows from t+1.
    a.base = 0;
    latency_of_change(a, lat);
    // The base set now is on the input in the next cycle t; the value changes in t+1.
    $display("directed %s: cong_base change to cong_value: %0d cycles (specified 1)", a.name,
             lat - 1);
    if (lat != 2) a.fail($sformatf("base change shows after %0d cycles, specified 1", lat - 1));
    expect_value(a, 4, "zero-load intervals at base 0");
    // Credit return in cycle c: the value follows from c+3.
    a.nxt_take[2] = 1'b1;
    a.wait_cycles(40);
    a.nxt_ret[2] = 1'b1;
    latency_of_change(a, lat);
    $display("directed %s: credit return to cong_value: %0d cycles (specified 3)", a.name, lat - 1);
    if (lat != 4) a.fail($sformatf("credit return shows after %0d cycles, specified 3", lat - 1));
    // 7 x 4 + 40 = 68, >> 3 = 8.
    expect_value(a, 8, "one interval of 40 in a window of 4s");
    // Saturation at 255: eight intervals of 300 cycles, returned on alternating VCs.
    for (int k = 0; k < CONG_WINDOW; k++) flit(a, 3 - (k % 2), 300);
    a.wait_cycles(4);
    #0.01;
    expect_value(a, 255, "eight saturated intervals at base 0");
    a.base = 200;
    a.wait_cycles(2);
    #0.01;
    expect_value(a, 55, "saturated window at base 200");
    a.base = 255;
    a.wait_cycles(2);
    #0.01;
    expect_value(a, 0, "saturated window at base 255");
    a.base = 0;
    // Out of VC order: stamps on VCs 0..3 in that order, credits back as 2, 0, 3, 1, each
    // interval set by its own VC's stamp.
    for (int v = 0; v < NUM_VCS; v++) begin
      a.nxt_take[v] = 1'b1;
      a.wait_cycles(3 + v);
    end
    foreach (order[i]) begin
      a.nxt_ret[order[i]] = 1'b1;
      a.wait_cycles(2 + i);
    end
    // Take and return in one cycle: fill VC 1, then return its oldest while it takes a new one.
    for (int k = 0; k < int'(a.vc_depth); k++) begin
      a.nxt_take[1] = 1'b1;
      a.wait_cycles(2);
    end
    for (int k = 0; k < 6; k++) begin
      a.nxt_take[1] = 1'b1;
      a.nxt_ret[1]  = 1'b1;
      a.wait_cycles(1 + k % 3);
    end
    for (int k = 0; k < int'(a.vc_depth); k++) begin
      a.nxt_ret[1] = 1'b1;
      a.wait_cycles(1);
    end
    // Take on one VC and return on another in one cycle.
    a.nxt_take[0] = 1'b1;
    a.wait_cycles(5);
    a.nxt_take[3] = 1'b1;
    a.nxt_ret[0]  = 1'b1;
    a.wait_cycles(7);
    a.nxt_ret[3] = 1'b1;
    a.wait_cycles(1);
    // A return on a VC without a stamp: no interval.
    a.wait_cycles(6);
    // The bound checker treats this input as illegal (it never occurs after a common reset);
    // the specification defines its result, so assertions are off for these cycles only.
    assert_off();
    a.nxt_ret[2] = 1'b1;
    latency_of_change(a, lat);
    assert_on();
    if (lat != 0) a.fail("a credit returned without a stamp changed the value");
    // An interval of 1030 cycles counts as 6.
    for (int k = 0; k < CONG_WINDOW; k++) flit(a, 0, 4);
    flit(a, 0, 1030);
    a.wait_cycles(4);
    #0.01;
    // 7 x 4 + 6 = 34 >> 3 = 4
    expect_value(a, 4, "interval of 1030 cycles modulo 1024");
    a.wait_cycles(4);
    if (a.ref_m.n_take_ret_full == 0 || a.ref_m.n_out_of_order == 0 || a.ref_m.n_sat == 0
        || a.ref_m.n_ret_empty == 0) begin
      a.fail("directed cases not all reached");
    end
    $display("directed %s: %0d cycles checked", a.name, a.n_checks);
  endtask
endclass
