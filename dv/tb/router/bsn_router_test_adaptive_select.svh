// adaptive_select: the route selector's choice between two productive ports, per quadrant of
// destinations (every pair of productive ports of this router), each scenario from a reset:
// XY tie-break (equal congestion and credits: the XY port); lower congestion wins (XY port
// congested: the other port, on VC 3); lower congestion wins over more credits (other port
// congested, XY port with fewer VC 3 credits: the XY port); credit tie-break (equal congestion,
// XY port with fewer VC 3 credits: the other port); equal credits (both ports one credit down:
// the XY port); one productive direction (its port, however congested); and a head that
// entered on a router input with a y-to-x turn ahead (minimal, not XY), with its XY port
// congested. Each outcome is checked against the expectation of the scenario and against the
// selection checker, whose deciding state must be exact.
class bsn_router_test_adaptive_select extends bsn_router_adaptive_test;
  localparam int unsigned CONG_DLY = 12;
  localparam int unsigned CONG_FLITS = 12;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned d    [$];
    port_e       px   [$];
    port_e       py   [$];
    int unsigned half;
    bsn_link_pkt p;
    half = (env.vc_depth >= 2) ? env.vc_depth / 2 : 1;
    diagonals(d, px, py);
    foreach (d[k]) begin
      string tag;
      tag = $sformatf("to node %0d (XY %s, other %s)", d[k], px[k].name(), py[k].name());
      scen_reset();
      send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p);
      expect_out({"XY tie-break ", tag}, p, px[k], -1);

      scen_reset();
      build_cong(px[k], CONG_DLY, CONG_FLITS);
      send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p);
      expect_out({"lower congestion, XY port congested ", tag}, p, py[k], VC_RSP_ADAPTIVE);

      scen_reset();
      build_cong(py[k], CONG_DLY, CONG_FLITS);
      hold_credits(px[k], half);
      send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p);
      expect_out({"lower congestion before credits ", tag}, p, px[k], -1);
      give_back(px[k]);

      scen_reset();
      hold_credits(px[k], half);
      send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p);
      expect_out({"credit tie-break ", tag}, p, py[k], VC_RSP_ADAPTIVE);
      give_back(px[k]);

      if (env.vc_depth >= 2) begin
        scen_reset();
        hold_credits(px[k], 1);
        hold_credits(py[k], 1);
        send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p);
        expect_out({"equal credits ", tag}, p, px[k], -1);
        give_back(px[k]);
        give_back(py[k]);
      end
      settle();
    end
    one_direction();
    turn_input();
    env.drain(4000);
    $display("adaptive_select: %0d scenarios", n_scen);
    if (n_scen == 0) tb_error("adaptive_select: no scenario ran");
  endtask

  // One productive direction: every output port but L, with that port congested.
  task one_direction();
    bsn_link_pkt p;
    port_e       ex[$];
    for (int o = 1; o < NUM_PORTS; o++) begin
      int unsigned dd[$];
      if (!env.present[o]) continue;
      single_dsts(PORT_L, port_e'(o), VC_RSP_ADAPTIVE, dd);
      if (dd.size() == 0) continue;
      scen_reset();
      build_cong(port_e'(o), CONG_DLY, CONG_FLITS);
      send_head(PORT_L, dd[0], VC_RSP_ADAPTIVE, p);
      expect_out($sformatf("one productive direction to node %0d", dd[0]), p, port_e'(o), -1);
    end
  endtask

  // A head from a router input whose destination has two productive ports here (it turns from
  // y to x or goes on in x with a y offset left), with its XY port congested.
  task turn_input();
    bsn_link_pkt p;
    for (int i = 1; i < NUM_PORTS; i++) begin
      for (int unsigned n = 0; n < env.num_nodes(); n++) begin
        logic  [NUM_PORTS-1:0] m;
        port_e                 xy;
        port_e                 other;
        m = env.prod_of(n);
        if (!env.present[i] || !env.legal_min(port_e'(i), n) || $countones(m) != 2) continue;
        if (m[i]) continue;
        xy    = env.out_of(n);
        other = xy;
        for (int q = 1; q < NUM_PORTS; q++) if (m[q] && q != int'(xy)) other = port_e'(q);
        scen_reset();
        build_cong(xy, CONG_DLY, CONG_FLITS);
        send_head(port_e'(i), n, VC_RSP_ADAPTIVE, p);
        expect_out($sformatf(
                   "from input %s to node %0d, XY port %s congested", port_name(i), n, xy.name()),
                   p, other, VC_RSP_ADAPTIVE);
        break;
      end
    end
  endtask
endclass
