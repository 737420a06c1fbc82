// age_bound: a permanent high-QoS flood from the other inputs into one output, on the VCs other
// than VC 0 (request high class and both response VCs, QoS level 3), while one low-QoS packet
// (level 0, VC 0) from a remaining input must get through. Its flits lose switch allocation at
// the output on QoS until the age counter lifts them: per the router specification a
// non-speculative request waits at most SA_AGE_BOUND + NUM_VCS * P cycles (P = built ports).
// The wait is measured at the ports: head latency beyond the zero-load 3 cycles, and for every
// further flit its gap to the previous one beyond 1 cycle. The longest wait must also reach
// SA_AGE_BOUND, as the level-3 requests win the output until the age counter lifts the level-0
// one.
class bsn_router_test_age_bound extends bsn_router_test;
  localparam int ROUTER_LAT = 3;
  int unsigned low_pkts  = 6;
  bit          flooding;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  virtual task run();
    port_e       o;
    port_e       ins      [$];
    port_e       low_in;
    int unsigned nports;
    int          bound;
    longint      wait_max;
    // Output with the most legal inputs; the low-QoS packet comes from L when it can.
    nports = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (env.present[p]) nports++;
    bound = env.age_bound + NUM_VCS * nports;
    for (int c = 0; c < NUM_PORTS; c++) begin
      port_e cand[$];
      for (int i = 0; i < NUM_PORTS; i++) begin
        int unsigned d[$];
        env.dsts_to(port_e'(i), port_e'(c), d);
        if (d.size() != 0) cand.push_back(port_e'(i));
      end
      if (cand.size() > ins.size()) begin
        o   = port_e'(c);
        ins = cand;
      end
    end
    low_in = ins[0];
    foreach (ins[j]) if (ins[j] == PORT_L) low_in = PORT_L;
    $display("age_bound: flood into %s from %0d inputs, low-QoS packet from %s, bound %0d",
             o.name(), ins.size() - 1, low_in.name(), bound);
    env.set_rcv_delay(0, 0);
    flooding           = 1'b1;
    env.deadlock_check = 1'b0;
    // Flood: keep every flood input's VCs 1..3 queued with long level-3 packets.
    fork
      while (flooding) begin
        foreach (ins[j]) begin
          if (ins[j] == low_in) continue;
          for (int v = 1; v < NUM_VCS; v++) begin
            if (env.drv[ins[j]].queued(v) < 2) begin
              int unsigned d[$];
              // An adaptive response floods o only when o is its one productive port.
              env.dsts_to_vc(ins[j], o, vc_t'(v), d);
              if (d.size() == 0) env.dsts_to(ins[j], o, d);
              env.drv[ins[j]].push(env.make_pkt(
                                   ins[j], d[$urandom_range(d.size()-1)], vc_t'(v), 17, 3));
            end
          end
        end
        env.wait_cycles(1);
      end
    join_none
    env.wait_cycles(100);
    wait_max = 0;
    for (int k = 0; k < low_pkts; k++) begin
      bsn_link_pkt p;
      int unsigned d [$];
      longint      w;
      env.dsts_to(low_in, o, d);
      p = env.make_pkt(low_in, d[0], VC_REQ_NORMAL, 3, 0);
      env.drv[low_in].push(p);
      begin
        longint t0;
        t0 = env.cycle;
        while (!p.delivered && env.cycle - t0 < longint'(20 * bound)) env.wait_cycles(1);
      end
      if (!p.delivered) begin
        tb_error($sformatf(
                 "age_bound: low-QoS packet %0d not delivered within %0d cycles", k, 20 * bound));
        break;
      end
      w = p.arr_cycle - p.inj_cycle - ROUTER_LAT;
      $display("age_bound: low-QoS packet %0d head waited %0d cycles, packet took %0d cycles", k,
               w, p.arr_tail_cycle - p.inj_cycle + 1);
      if (w > wait_max) wait_max = w;
      if (w > bound) begin
        tb_error($sformatf("age_bound: low-QoS head waited %0d cycles, bound %0d", w, bound));
      end
      // Every further flit: its gap to the previous flit beyond one cycle.
      for (int unsigned f = 1; f < p.nflits(); f++) begin
        w = p.arr_fcycle[f] - p.arr_fcycle[f-1] - 1;
        if (w > wait_max) wait_max = w;
        if (w > bound) begin
          tb_error($sformatf("age_bound: low-QoS flit %0d waited %0d cycles, bound %0d", f, w, bound
                   ));
        end
      end
      env.wait_cycles($urandom_range(40, 5));
    end
    flooding           = 1'b0;
    env.deadlock_check = 1'b1;
    env.drain(20000);
    env.check_idle_credits();
    $display("MEASURE age_bound_wait=%0d cycles (bound %0d)", wait_max, bound);
    // QoS ranking: while the flood presents level-3 requests, the level-0 request loses at the
    // output until its age counter lifts it, after SA_AGE_BOUND losses; so at least one of the
    // waits, each under a permanent flood, lasts SA_AGE_BOUND cycles.
    if (wait_max < longint'(env.age_bound)) begin
      tb_error($sformatf(
               "age_bound: longest low-QoS wait %0d cycles, below SA_AGE_BOUND %0d: %s",
               wait_max,
               env.age_bound,
               "the level-3 flood did not win the output before the lift"
               ));
    end
  endtask
endclass
