// reset_traffic: random credit traffic with resets of 1 to 4 cycles at random points, several of
// them within three cycles of a credit return, so that intervals are in flight in the monitor's
// pipeline when reset comes. After each reset the traffic restarts with an empty model (the
// monitor's state, including its stamps, is cleared, and the flits in flight are forgotten as
// the router's are), and the check goes on cycle by cycle.
class bsn_cong_mon_test_reset_traffic extends bsn_cong_mon_test;
  function new(bsn_cong_agent agents[$]);
    super.new(agents);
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

  task run_one(bsn_cong_agent a);
    a.rand_on = 1'b1;
    for (int unsigned k = 0; k < 40; k++) begin
      bsn_cong_mon_test_random::set_phase(a, k);
      a.wait_cycles($urandom_range(600, 20));
      // Half of the resets right after a credit return.
      if (k % 2 == 0) begin
        while (a.cur_ret == '0) a.wait_cycles(1);
        a.wait_cycles($urandom_range(2));
      end
      reset(a, $urandom_range(4, 1));
    end
    settle(a, 8);
    a.rand_on = 1'b0;
    $display("%s: %0d cycles checked, %0d reset cycles, %0d with an interval in flight", a.name,
             a.n_checks, a.ref_m.n_resets, a.ref_m.n_reset_in_flight);
    if (a.ref_m.n_reset_in_flight == 0) a.fail("no reset with an interval in flight");
  endtask
endclass
