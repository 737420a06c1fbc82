// mc_random: random mixes of unicast and multicast heads at every present input (multicast
// specification, router), as random_all: every VC for unicast packets (1..MAX_LEN flits),
// both request VCs for multicast packets (random destination sets legal from the input, 1 to
// VC_DEPTH-1 beats), random QoS and injection gaps, while every output withholds credits at
// random by phase (free flowing, light and heavy backpressure). The scoreboard checks every
// copy and unicast packet, and the order per input, VC and output; at the end every credit
// must be back and a credit probe per output VC shows that no credit was lost.
class bsn_router_test_mc_random extends bsn_router_test_random_all;
  int unsigned mc_pct = 35;

  function new(bsn_router_env env);
    super.new(env);
    pkts_per_input = 900;
  endfunction

  virtual function bsn_link_pkt next_pkt(port_e i, bsn_link_pkt_cfg cfg);
    bsn_link_pkt p;
    if ($urandom_range(99) < mc_pct) begin
      p = env.rand_mcast(i, $urandom_range(70, 10));
      if (p != null) return p;
    end
    return env.rand_pkt(i, cfg);
  endfunction

  virtual task run();
    void'($value$plusargs("mc_pct=%d", mc_pct));
    super.run();
    $display("MEASURE mc_random: %0d multicast copies, %0d packets delivered", env.sb.n_mc_copies,
             env.sb.n_del);
    if (env.sb.n_mc_copies == 0) tb_error("mc_random: no multicast copy delivered");
  endtask
endclass
