// bsn_cong_mon_test: base of the congestion monitor tests. run() is the test body, started after
// the first reset; it drives every agent (one per monitor configuration) and returns when done.
virtual class bsn_cong_mon_test;
  bsn_cong_agent agents[$];

  function new(bsn_cong_agent agents[$]);
    this.agents = agents;
  endfunction

  pure virtual task run();

  // Reset of n cycles on agent a, with one idle cycle after it.
  static task reset(bsn_cong_agent a, int unsigned n);
    repeat (n) begin
      a.nxt_rst = 1'b1;
      a.wait_cycles(1);
    end
    a.nxt_rst = 1'b0;
    a.wait_cycles(1);
  endtask

  // Stops new flits of the random generator, waits until every credit has returned, then n
  // more cycles.
  static task settle(bsn_cong_agent a, int unsigned n);
    a.take_pct = 0;
    while (a.outstanding() != 0) a.wait_cycles(1);
    a.wait_cycles(n);
  endtask
endclass
