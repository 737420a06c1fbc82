// credit_loop: the credit round trip on a router-to-router link. One VC carries a stream of
// back-to-back 17-flit packets from a node to its east neighbour (NI receivers return credits
// at once), so the stream is bound by that VC's credit loop between the two routers. The
// architecture states a round trip of at most 5 cycles, so that one VC of VC_DEPTH flits
// sustains min(1, VC_DEPTH / 5) flits per cycle (0.8 at four flits). Prints the rate on every
// VC and the flit-to-credit interval on the link, and fails below the target.
class bsn_mesh_test_credit_loop extends bsn_mesh_test;
  localparam int ROUND_TRIP = 5;
  int unsigned pkts = 10;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    real             need;
    real             worst;
    bsn_link_hop_chk hc;
    hc = bsn_link_hop_chk::get();
    hc.clear_stats();
    need  = (env.vc_depth >= ROUND_TRIP) ? 1.0 : real'(env.vc_depth) / real'(ROUND_TRIP);
    worst = 2.0;
    env.set_rcv_delay(0, 0);
    for (int v = 0; v < NUM_VCS; v++) begin
      bsn_link_pkt first;
      bsn_link_pkt last;
      int unsigned nflits;
      real         rate;
      nflits = 0;
      for (int unsigned k = 0; k < pkts; k++) begin
        last = env.make_pkt(env.node(0, 0), env.node(1, 0), vc_t'(v), 17, 0);
        if (k == 0) first = last;
        nflits += last.nflits();
        env.drv[env.node(0, 0)].push(last);
      end
      env.drain(5000);
      rate = real'(nflits) / real'(last.arr_tail_cycle - first.arr_cycle + 1);
      $display("credit_loop: VC %0d: %0d flits in %0d cycles, %0.3f flits/cycle", v, nflits,
               last.arr_tail_cycle - first.arr_cycle + 1, rate);
      if (rate < worst) worst = rate;
    end
    $display("MEASURE link_flit_to_credit=%0d..%0d cycles (router-to-router link)", hc.crd_int_min,
             hc.crd_int_max);
    $display("MEASURE single_vc_link_rate=%0.3f flits/cycle (target >= %0.3f)", worst, need);
    if (worst < need - 0.001) begin
      tb_error($sformatf("credit_loop: one VC sustains %0.3f flits/cycle, target %0.3f", worst, need
               ));
    end
    env.check_idle_credits();
  endtask
endclass
