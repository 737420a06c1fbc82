// bsn_router_adaptive_test: base of the adaptive routing tests of the router bench. Scenario
// helpers build the state that the route selector reads, only through the router's ports:
// congestion on an output by request flits whose credits the receiver returns late; fewer VC 3
// credits on an output by single-flit adaptive packets whose credits the receiver withholds; an
// allocated VC 3 on an output by an open adaptive packet (head sent, the rest held back at the
// driver). Adaptive packets that must use VC 3 of an XY port go while its VC 2 is kept
// allocated by an open escape packet. The test head comes from input L on VC 3 unless stated;
// its outcome is read from the selection checker of the bound flit monitor (exact decision, the
// port and VC it left on, the state of the deciding cycle).
virtual class bsn_router_adaptive_test extends bsn_router_test;
  int unsigned n_scen;
  int unsigned n_open;  // open packets (held back at a driver), outstanding on purpose

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  // Clean start of a scenario: reset of the router and the agents, no holds, no delays.
  task scen_reset();
    bsn_link_sel_chk sc;
    env.reset(8);
    foreach (env.rcv[o]) begin
      if (env.rcv[o] == null) continue;
      env.rcv[o].vc_hold = '0;
      env.rcv[o].hold    = 1'b0;
      env.rcv[o].set_delay(0, 0);
      env.rcv[o].set_stall(0, 1);
    end
    foreach (env.drv[i]) if (env.drv[i] != null) env.drv[i].vc_hold = '0;
    n_open            = 0;
    sc                = env.sel();
    sc.keep_decisions = 1'b1;
    env.wait_cycles(4);
  endtask

  // Destinations whose one productive port here is o, reachable from input i by a packet on
  // VC v (XY-legal; for VC 3 minimal-legal).
  function void single_dsts(port_e i, port_e o, vc_t v, output int unsigned d[$]);
    d.delete();
    for (int unsigned n = 0; n < env.num_nodes(); n++) begin
      logic [NUM_PORTS-1:0] m;
      m = env.prod_of(n);
      if (!m[o] || $countones(m) != 1) continue;
      if (v == VC_RSP_ADAPTIVE ? env.legal_min(i, n) : env.legal(i, n)) d.push_back(n);
    end
  endfunction

  // An input other than the excluded ones with a single-productive destination through o.
  function bit input_for(port_e o, vc_t v, port_e excl[$], output port_e i,
                         output int unsigned dst);
    for (int k = NUM_PORTS - 1; k >= 0; k--) begin
      int unsigned d    [$];
      bit          skip;
      skip = 1'b0;
      foreach (excl[j]) if (excl[j] == port_e'(k)) skip = 1'b1;
      if (skip || !env.present[k]) continue;
      single_dsts(port_e'(k), o, v, d);
      if (d.size() != 0) begin
        i   = port_e'(k);
        dst = d[0];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bsn_link_pkt pkt(port_e i, int unsigned dst, vc_t v, int unsigned len);
    return (v == VC_RSP_ADAPTIVE) ? env.make_rsp_min(i, dst, len, 0) :
        env.make_pkt(i, dst, v, len, 0);
  endfunction

  // Waits until nothing but the open packets is queued or outstanding, and every receiver
  // buffer without a hold has returned its credits.
  task settle();
    int unsigned n;
    n = 0;
    while ((env.queued() > n_open || env.sb.outstanding() > n_open) && n < 2000) begin
      env.wait_cycles(1);
      n++;
    end
    foreach (env.rcv[o]) begin
      if (env.rcv[o] == null) continue;
      for (int v = 0; v < NUM_VCS; v++) begin
        n = 0;
        while (!env.rcv[o].vc_hold[v] && env.rcv[o].occupancy(
            v
        ) != 0 && n < 2000) begin
          env.wait_cycles(1);
          n++;
        end
      end
    end
    env.wait_cycles(6);
  endtask

  // Congestion on output o: n request flits whose credits return dly cycles after arrival
  // (interval dly + 2 each), then credits at once again.
  task build_cong(port_e o, int unsigned dly, int unsigned n);
    port_e       i;
    port_e       ex  [$];
    int unsigned dst;
    if (!input_for(o, VC_REQ_NORMAL, ex, i, dst)) begin
      tb_error($sformatf("no input for requests to %s", o.name()));
      return;
    end
    env.rcv[o].set_delay(dly, dly);
    for (int k = 0; k < int'(n); k++) env.drv[i].push(pkt(i, dst, VC_REQ_NORMAL, 1));
    settle();
    env.rcv[o].set_delay(0, 0);
    env.wait_cycles(4);
  endtask

  // Opens a 3-flit packet on VC v from i to dst: its head leaves, the rest is held at the
  // driver until release_open(i, v).
  task open_pkt(port_e i, int unsigned dst, vc_t v);
    env.drv[i].push(pkt(i, dst, v, 3));
    while (env.drv[i].pos[v] == 0) env.wait_cycles(1);
    env.drv[i].vc_hold[v] = 1'b1;
    n_open++;
    env.wait_cycles(8);
  endtask

  task release_open(port_e i, vc_t v);
    env.drv[i].vc_hold[v] = 1'b0;
    n_open--;
  endtask

  // Keeps VC 2 of output o allocated (an open escape packet from L) while body() runs.
  task block_escape(port_e o, output bit ok);
    int unsigned d[$];
    single_dsts(PORT_L, o, VC_RSP_ESCAPE, d);
    ok = (d.size() != 0);
    if (!ok) begin
      tb_error($sformatf("no escape packet from L to %s", o.name()));
      return;
    end
    open_pkt(PORT_L, d[0], VC_RSP_ESCAPE);
  endtask

  // Leaves VC 3 of output o allocated by an open adaptive packet from an input not in excl
  // (returned in i); VC 2 of o is kept allocated meanwhile so that the packet takes VC 3.
  task take_vc3(port_e o, port_e excl[$], output port_e i);
    int unsigned     dst;
    bit              ok;
    longint unsigned n0;
    if (!input_for(o, VC_RSP_ADAPTIVE, excl, i, dst)) begin
      tb_error($sformatf("no input for an adaptive packet to %s", o.name()));
      return;
    end
    block_escape(o, ok);
    n0 = env.rcv[o].flits_rcvd_vc[VC_RSP_ADAPTIVE];
    open_pkt(i, dst, VC_RSP_ADAPTIVE);
    if (env.rcv[o].flits_rcvd_vc[VC_RSP_ADAPTIVE] == n0) begin
      tb_error($sformatf("scenario: the open adaptive packet did not take VC 3 of %s", o.name()));
    end
    release_open(PORT_L, VC_RSP_ESCAPE);
    settle();
  endtask

  // Takes n VC 3 credits of output o: n single-flit adaptive packets on VC 3 (VC 2 of o kept
  // allocated meanwhile) whose credits the receiver withholds until give_back(o).
  task hold_credits(port_e o, int unsigned n);
    port_e           i;
    port_e           ex  [$];
    int unsigned     dst;
    bit              ok;
    longint unsigned n0;
    if (n == 0) return;
    if (!input_for(o, VC_RSP_ADAPTIVE, ex, i, dst)) begin
      tb_error($sformatf("no input for adaptive packets to %s", o.name()));
      return;
    end
    env.rcv[o].vc_hold[VC_RSP_ADAPTIVE] = 1'b1;
    block_escape(o, ok);
    n0 = env.rcv[o].flits_rcvd_vc[VC_RSP_ADAPTIVE];
    for (int k = 0; k < int'(n); k++) env.drv[i].push(pkt(i, dst, VC_RSP_ADAPTIVE, 1));
    while (env.drv[i].queued(VC_RSP_ADAPTIVE) != 0) env.wait_cycles(1);
    env.wait_cycles(8);
    if (env.rcv[o].flits_rcvd_vc[VC_RSP_ADAPTIVE] - n0 != n) begin
      tb_error($sformatf(
               "scenario: %0d of %0d VC 3 credits of %s taken",
               env.rcv[o].flits_rcvd_vc[VC_RSP_ADAPTIVE] - n0,
               n,
               o.name()
               ));
    end
    release_open(PORT_L, VC_RSP_ESCAPE);
    settle();
  endtask

  task give_back(port_e o);
    env.rcv[o].vc_hold[VC_RSP_ADAPTIVE] = 1'b0;
  endtask

  // Sends the test packet (one head-tail flit, so that it fits the credits a scenario leaves)
  // from input i to dst on VC v and waits for it (at most timeout cycles).
  task send_head(port_e i, int unsigned dst, vc_t v, output bsn_link_pkt p,
                 input int unsigned timeout = 200);
    int unsigned n;
    p = pkt(i, dst, v, 1);
    env.drv[i].push(p);
    n = 0;
    while (!p.delivered && n < timeout) begin
      env.wait_cycles(1);
      n++;
    end
  endtask

  // The outcome of p against the expectation: delivered at port o, on VC vc (or on 2 or 3 when
  // vc < 0), and for an adaptive head an exact decision of the selection checker.
  function void expect_out(string what, bsn_link_pkt p, port_e o, int vc);
    bsn_link_sel_chk             s;
    bsn_link_sel_chk::decision_t d;
    n_scen++;
    s = env.sel();
    if (!p.delivered) begin
      tb_error($sformatf("%s: %s not delivered", what, p.sprint()));
      return;
    end
    if (p.arr_link != int'(o) || (vc >= 0 && int'(p.arr_vc) != vc)) begin
      tb_error($sformatf(
               "%s: %s left on %s VC %0d, expected %s VC %s",
               what,
               p.sprint(),
               port_name(
                   p.arr_link
               ),
               p.arr_vc,
               o.name(),
               (vc >= 0) ? $sformatf(
                   "%0d", vc
               ) : "2 or 3"
               ));
    end
    if (p.vc == VC_RSP_ADAPTIVE) begin
      s.flush_checks();
      if (!s.decision.exists(p.id)) begin
        tb_error($sformatf("%s: no selection check of %s", what, p.sprint()));
        return;
      end
      d = s.decision[p.id];
      if (!d.exact)
        tb_error($sformatf("%s: the deciding state of %s is not exact", what, p.sprint()));
      $display("%s: %s left on %s VC %0d;%s", what, p.sprint(), port_name(p.arr_link), p.arr_vc,
               s.state_str(d));
    end else begin
      $display("%s: %s left on %s VC %0d", what, p.sprint(), port_name(p.arr_link), p.arr_vc);
    end
  endfunction

  // Destinations from L with two productive ports, one per quadrant: dst, XY port, other port.
  function void diagonals(output int unsigned d[$], output port_e px[$], output port_e py[$]);
    bit seen[int];
    d.delete();
    px.delete();
    py.delete();
    for (int unsigned n = 0; n < env.num_nodes(); n++) begin
      logic  [NUM_PORTS-1:0] m;
      port_e                 xy;
      m  = env.prod_of(n);
      xy = env.out_of(n);
      if ($countones(m) != 2 || seen.exists(int'(m))) continue;
      seen[int'(m)] = 1'b1;
      d.push_back(n);
      px.push_back(xy);
      for (int q = 1; q < NUM_PORTS; q++) if (m[q] && q != int'(xy)) py.push_back(port_e'(q));
    end
  endfunction
endclass
