// mc_back_to_back: multicast packets back to back (multicast specification, router: whole-packet
// buffering, timing). Phase 1: from the local input only, PKTS packets of the most beats with
// random sets, all queued at once on one request VC, then on both, without backpressure: each
// head behind a tail is served only after every branch of the packet before it; the switch-slot
// use of the input (sum of branches x flits over the cycles from the first head to the last
// tail) is printed. Phase 2: every present input, both request VCs, multicast packets only,
// queued at once, with light backpressure. Phase 3: multicast and unicast packets alternating on
// each request VC of every input. The scoreboard checks every copy and the order per input, VC
// and output; at the end every credit is back.
class bsn_router_test_mc_back_to_back extends bsn_router_test;
  localparam int unsigned PKTS = 40;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  // PKTS multicast packets from the local input on the VCs of vcs; returns the switch-slot use
  // in percent (slots the packets need over the cycles they took at the outputs).
  task automatic local_burst(bit [VCS_PER_VNET-1:0] vcs, output real slot_use);
    bsn_link_pkt q          [$];
    longint      first = -1;
    longint      last = -1;
    longint      slots = 0;
    for (int unsigned n = 0; n < PKTS; n++) begin
      bsn_link_pkt p;
      vc_t         v;
      do p = env.rand_mcast(PORT_L, 40); while (p == null);
      v = vcs[1] && (!vcs[0] || n % 2 == 1) ? VC_REQ_HIGH : VC_REQ_NORMAL;
      p = env.make_mcast(PORT_L, p.dst_set, v, env.mc_max_beats(), 0);
      q.push_back(p);
      env.drv[PORT_L].push(p);
    end
    env.drain(20000);
    foreach (q[k]) begin
      slots += q[k].mc_sink.size() * q[k].nflits();
      foreach (q[k].mc_sink[j]) begin
        if (q[k].mc_arr_cycle[j] >= 0 && (first < 0 || q[k].mc_arr_cycle[j] < first))
          first = q[k].mc_arr_cycle[j];
        if (q[k].mc_arr_tail[j] > last) last = q[k].mc_arr_tail[j];
      end
    end
    slot_use = (last > first) ? 100.0 * real'(slots) / real'(last - first + 1) : 0.0;
  endtask

  virtual task run();
    real use1;
    real use2;
    env.set_rcv_delay(0, 0);
    env.set_rcv_stall(0, 1);
    local_burst(2'b01, use1);
    local_burst(2'b11, use2);
    env.check_idle_credits();
    // Phase 2: multicast only from every input.
    env.set_rcv_delay(0, 3);
    env.set_rcv_stall(5, 8);
    foreach (env.drv[i]) begin
      if (env.drv[i] == null) continue;
      for (int unsigned n = 0; n < PKTS; n++) begin
        bsn_link_pkt p = env.rand_mcast(port_e'(i), $urandom_range(80, 20));
        if (p != null) env.drv[i].push(p);
      end
    end
    env.drain(40000);
    env.check_idle_credits();
    // Phase 3: multicast and unicast alternating on each request VC.
    foreach (env.drv[i]) begin
      int unsigned d[$];
      if (env.drv[i] == null) continue;
      env.legal_dsts(port_e'(i), d);
      for (int unsigned n = 0; n < PKTS; n++) begin
        bsn_link_pkt p;
        p = env.rand_mcast(port_e'(i), 50);
        if (p != null) env.drv[i].push(p);
        if (d.size() == 0) continue;
        env.drv[i].push(env.make_pkt(
                        port_e'(i),
                        d[$urandom_range(
                            d.size()-1
                        )],
                        vc_t'($urandom_range(
                            VCS_PER_VNET - 1
                        )),
                        $urandom_range(
                            5, 1
                        ),
                        $urandom_range(
                            3)
                        ));
      end
    end
    env.drain(40000);
    env.set_rcv_delay(0, 0);
    env.set_rcv_stall(0, 1);
    env.wait_cycles(20);
    env.check_idle_credits();
    $display("MEASURE mc_back_to_back: local input switch-slot use %0.1f percent on one VC, %s",
             use1, $sformatf("%0.1f percent on two VCs; %0d copies", use2, env.sb.n_mc_copies));
  endtask
endclass
