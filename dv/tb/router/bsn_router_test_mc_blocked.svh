// mc_blocked: a blocked branch does not hold the others (multicast specification, router:
// whole-packet buffering, a blocked branch never holds the others). Output port B (E at the
// five-port router, N at the edge-pair corner router) is blocked on request VC 0 for BLOCK
// cycles: a unicast packet from another input keeps B's VC 0 allocated (its head sent, the rest
// held at its driver) and B's receiver withholds every credit. A multicast packet on the local
// input's VC 0 with a branch on every port it can use must deliver every other branch within
// the block, return no credit upstream while its branch on B is pending (the VC is not freed
// before the last branch), and deliver the branch on B after the block ends; unicast traffic
// from the other inputs to the other ports is delivered during the block.
class bsn_router_test_mc_blocked extends bsn_router_test;
  localparam int unsigned BLOCK = 2000;
  localparam int unsigned UNI_PKTS = 40;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  // An input other than the local one with a destination behind port b, and that destination.
  function bit blocker_for(port_e b, output port_e i, output int unsigned dst);
    for (int k = 1; k < NUM_PORTS; k++) begin
      int unsigned d[$];
      if (env.drv[k] == null) continue;
      env.dsts_to(port_e'(k), b, d);
      if (d.size() == 0) continue;
      i   = port_e'(k);
      dst = d[0];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual task run();
    port_e                          b;
    port_e                          bi;
    int unsigned                    bdst;
    bsn_link_pkt                    blk;
    bsn_link_pkt                    mc;
    logic        [MCAST_MASK_W-1:0] set = '0;
    bsn_link_pkt                    uni      [$];
    int                             kb = -1;
    b = env.present[PORT_W] ? PORT_E : PORT_N;
    if (!blocker_for(b, bi, bdst)) begin
      tb_error($sformatf("mc_blocked: no input reaches %s", b.name()));
      return;
    end
    // Hold output VC 0 of b: the blocking packet's head leaves, its body waits at its driver.
    blk = env.make_pkt(bi, bdst, VC_REQ_NORMAL, 3, 0);
    env.drv[bi].push(blk);
    while (env.drv[bi].pos[VC_REQ_NORMAL] == 0) env.wait_cycles(1);
    env.drv[bi].vc_hold[VC_REQ_NORMAL] = 1'b1;
    env.rcv[b].hold                    = 1'b1;
    env.wait_cycles(10);
    // A destination behind every port the local input reaches.
    for (int q = 0; q < NUM_PORTS; q++) begin
      int unsigned d[$];
      for (int unsigned n = 0; n < env.num_nodes(); n++) begin
        if (env.mc_legal(PORT_L, n) && env.out_of(n) == port_e'(q)) d.push_back(n);
      end
      if (d.size() != 0) set[d[$urandom_range(d.size()-1)]] = 1'b1;
    end
    mc = env.make_mcast(PORT_L, set, VC_REQ_NORMAL, env.mc_max_beats(), 0);
    foreach (mc.mc_sink[k]) if (mc.mc_sink[k] == int'(b)) kb = k;
    if (kb < 0 || mc.mc_sink.size() < 2) begin
      tb_error("mc_blocked: the multicast packet has no branch on the blocked port");
      return;
    end
    env.drv[PORT_L].push(mc);
    // Unicast traffic on VC 1 from every input, and on VC 0 from inputs other than the
    // blocker's, to every port but b.
    for (int k = 0; k < NUM_PORTS; k++) begin
      int unsigned d[$];
      int unsigned c[$];
      if (env.drv[k] == null) continue;
      env.legal_dsts(port_e'(k), d);
      foreach (d[j]) if (env.out_of(d[j]) != b) c.push_back(d[j]);
      if (c.size() == 0) continue;
      for (int unsigned n = 0; n < UNI_PKTS; n++) begin
        vc_t         v;
        bsn_link_pkt p;
        v = (k == int'(bi) || k == int'(PORT_L) || $urandom_range(1)) ? VC_REQ_HIGH : VC_REQ_NORMAL;
        p = env.make_pkt(port_e'(k), c[$urandom_range(c.size()-1)], v, $urandom_range(4, 1),
                         $urandom_range(3));
        env.drv[k].push(p);
        uni.push_back(p);
      end
    end
    env.deadlock_check = 1'b0;
    env.wait_cycles(BLOCK);
    foreach (mc.mc_sink[k]) begin
      if (k == kb) begin
        if (mc.mc_arr_cycle[k] >= 0)
          tb_error($sformatf("mc_blocked: the branch on the blocked port %s left", b.name()));
      end else if (mc.mc_arr_cycle[k] < 0) begin
        tb_error($sformatf(
                 "mc_blocked: branch %s not delivered while %s is blocked",
                 port_name(
                     mc.mc_sink[k]
                 ),
                 b.name()
                 ));
      end
    end
    foreach (uni[k]) begin
      if (!uni[k].delivered)
        tb_error(
            $sformatf(
            "mc_blocked: unicast %s not delivered while %s is blocked", uni[k].sprint(), b.name()));
    end
    if (env.drv[PORT_L].credits[VC_REQ_NORMAL] != env.vc_depth - mc.nflits())
      tb_error($sformatf(
               "mc_blocked: local VC 0 holds %0d credits with its %0d-flit %s",
               env.drv[PORT_L].credits[VC_REQ_NORMAL],
               mc.nflits(),
               "multicast packet pending, expected none returned"
               ));
    env.rcv[b].hold                    = 1'b0;
    env.drv[bi].vc_hold[VC_REQ_NORMAL] = 1'b0;
    env.deadlock_check                 = 1'b1;
    env.drain(2000);
    env.wait_cycles(20);
    if (mc.mc_arr_cycle[kb] < 0)
      tb_error($sformatf("mc_blocked: the branch on %s not delivered after the block", b.name()));
    env.check_idle_credits();
    $display("MEASURE mc_blocked: %0d branches, %0d delivered during the %0d-cycle block of %s, %s",
             mc.mc_sink.size(), mc.mc_sink.size() - 1, BLOCK, b.name(),
             $sformatf("%0d unicast packets on other ports during it", uni.size()));
  endtask
endclass
