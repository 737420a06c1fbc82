// adaptive_escape: escape fallback and the VC rules with congestion present, each scenario from
// a reset, per quadrant of destinations: VC 3 of both productive ports allocated (open packets):
// the head takes the XY port on the escape VC 2; no VC 3 credit on both productive ports: the
// XY port (VC 2, or VC 3 once a credit is back); in both the XY port is the congested one, so a
// selection that ignored availability would pick the other. A packet on VC 2 stays on VC 2 on
// its XY port, and requests on VC 0 and VC 1 keep their VC and XY port, with the XY port
// congested.
class bsn_router_test_adaptive_escape extends bsn_router_adaptive_test;
  localparam int unsigned CONG_DLY = 12;
  localparam int unsigned CONG_FLITS = 12;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned d [$];
    port_e       px[$];
    port_e       py[$];
    bsn_link_pkt p;
    diagonals(d, px, py);
    foreach (d[k]) begin
      string tag;
      port_e ex  [$];
      port_e ia;
      port_e ib;
      tag = $sformatf("to node %0d (XY %s, other %s)", d[k], px[k].name(), py[k].name());

      scen_reset();
      ex = '{PORT_L};
      take_vc3(px[k], ex, ia);
      ex.push_back(ia);
      take_vc3(py[k], ex, ib);
      build_cong(px[k], CONG_DLY, CONG_FLITS);
      send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p);
      expect_out({"fallback, VC 3 allocated on both ", tag}, p, px[k], VC_RSP_ESCAPE);
      release_open(ia, VC_RSP_ADAPTIVE);
      release_open(ib, VC_RSP_ADAPTIVE);
      settle();

      scen_reset();
      hold_credits(px[k], env.vc_depth);
      hold_credits(py[k], env.vc_depth);
      build_cong(px[k], CONG_DLY, CONG_FLITS);
      send_head(PORT_L, d[k], VC_RSP_ADAPTIVE, p, 60);
      // VA may give the head VC 3 of the XY port without a credit: return that port's credits.
      give_back(px[k]);
      for (int n = 0; n < 400 && !p.delivered; n++) env.wait_cycles(1);
      expect_out({"fallback, no VC 3 credit on both ", tag}, p, px[k], -1);
      give_back(py[k]);
      settle();

      scen_reset();
      build_cong(px[k], CONG_DLY, CONG_FLITS);
      send_head(PORT_L, d[k], VC_RSP_ESCAPE, p);
      expect_out({"escape VC stays XY on VC 2 ", tag}, p, px[k], VC_RSP_ESCAPE);
      for (int v = 0; v < 2; v++) begin
        send_head(PORT_L, d[k], vc_t'(v), p);
        expect_out($sformatf("request VC %0d stays XY %s", v, tag), p, px[k], v);
      end
    end
    env.drain(4000);
    $display("adaptive_escape: %0d scenarios", n_scen);
    if (n_scen == 0) tb_error("adaptive_escape: no scenario ran");
  endtask
endclass
