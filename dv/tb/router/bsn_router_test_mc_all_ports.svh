// mc_all_ports: multicast replication at zero load, one packet at a time (multicast
// specification, router: branches, lookahead, timing). From every present input, for every
// non-empty subset of the output ports that a branch entering there can use (every subset of
// the five ports from the local port of the five-port router, so all five at once), a packet
// with one or more destinations behind each chosen port, on both request VCs, with the most
// beats a VC buffer takes and with one beat. The scoreboard checks one copy per port of the
// set, each with its branch mask, the port set at the next router and hpar, on the input VC.
// Timing checks: the first copy's head leaves within ROUTER_LAT cycles like a unicast head;
// the branches leave in the order E, W, N, S, L and back to back (a packet of k branches and
// f flits from its first head to its last tail in k x f cycles); every credit returns.
class bsn_router_test_mc_all_ports extends bsn_router_test;
  localparam int ROUTER_LAT = 3;
  // Service order of the branches of one input VC.
  localparam port_e ORDER[NUM_PORTS] = '{PORT_E, PORT_W, PORT_N, PORT_S, PORT_L};

  int unsigned n_pkts;
  int unsigned n_five;
  int unsigned by_branches[NUM_PORTS+1];

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  // A destination set with one or two nodes behind every port of ports (nodes legal from i).
  function logic [MCAST_MASK_W-1:0] set_for(port_e i, logic [NUM_PORTS-1:0] ports);
    logic [MCAST_MASK_W-1:0] set = '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      int unsigned d[$];
      if (!ports[q]) continue;
      for (int unsigned n = 0; n < env.num_nodes(); n++) begin
        if (env.mc_legal(i, n) && env.out_of(n) == port_e'(q)) d.push_back(n);
      end
      if (d.size() == 0) return '0;
      d.shuffle();
      set[d[0]] = 1'b1;
      if (d.size() > 1 && $urandom_range(1)) set[d[1]] = 1'b1;
    end
    return set;
  endfunction

  // Checks the copies of p, sent alone: latency, service order and back-to-back branches.
  function void check_timing(bsn_link_pkt p, string what);
    longint first = -1;
    longint last = -1;
    longint prev = -1;
    int     k = p.mc_sink.size();
    foreach (p.mc_sink[j]) if (p.mc_arr_cycle[j] < 0) return;  // the scoreboard reports it
    foreach (ORDER[n]) begin
      foreach (p.mc_sink[j]) begin
        if (p.mc_sink[j] != int'(ORDER[n])) continue;
        if (prev >= 0 && p.mc_arr_cycle[j] <= prev)
          tb_error($sformatf(
                   "%s: branch %s left in cycle %0d, not after the branch before it (%0d)",
                   what,
                   ORDER[n].name(),
                   p.mc_arr_cycle[j],
                   prev
                   ));
        prev = p.mc_arr_cycle[j];
        if (first < 0) first = p.mc_arr_cycle[j];
        last = p.mc_arr_tail[j];
      end
    end
    if (first - p.inj_cycle > ROUTER_LAT)
      tb_error(
          $sformatf(
          "%s: first branch head latency %0d, at most %0d", what, first - p.inj_cycle, ROUTER_LAT));
    if (last - first + 1 != longint'(k * p.nflits()))
      tb_error($sformatf(
               "%s: %0d branches of %0d flits took %0d cycles, expected %0d",
               what,
               k,
               p.nflits(),
               last - first + 1,
               k * p.nflits()
               ));
  endfunction

  virtual task run();
    for (int i = 0; i < NUM_PORTS; i++) begin
      logic [NUM_PORTS-1:0] reach = '0;
      if (env.drv[i] == null) continue;
      for (int unsigned n = 0; n < env.num_nodes(); n++) begin
        if (env.mc_legal(port_e'(i), n)) reach[env.out_of(n)] = 1'b1;
      end
      for (int unsigned ps = 1; ps < (1 << NUM_PORTS); ps++) begin
        if ((ps & ~reach) != 0) continue;
        for (int v = 0; v < VCS_PER_VNET; v++) begin
          int unsigned beats[$];
          beats = '{env.mc_max_beats()};
          if (env.mc_max_beats() > 1) beats.push_back(1);
          foreach (beats[b]) begin
            bsn_link_pkt                    p;
            logic        [MCAST_MASK_W-1:0] set;
            set = set_for(port_e'(i), NUM_PORTS'(ps));
            p   = env.make_mcast(port_e'(i), set, vc_t'(v), beats[b], $urandom_range(3));
            env.drv[i].push(p);
            env.drain(400);
            env.wait_cycles(4);
            n_pkts++;
            by_branches[$countones(ps)]++;
            if ($countones(ps) == NUM_PORTS) n_five++;
            check_timing(p, $sformatf(
                         "%s ports %b VC %0d %0d beats", port_name(i), ps[4:0], v, beats[b]));
          end
        end
      end
    end
    env.check_idle_credits();
    $display("MEASURE mc_all_ports: %0d packets, by branches 1..5: %0d %0d %0d %0d %0d; %0d %s",
             n_pkts, by_branches[1], by_branches[2], by_branches[3], by_branches[4],
             by_branches[5], n_five, "to all five ports");
    if (n_pkts == 0) tb_error("mc_all_ports: no packet sent");
  endtask
endclass
