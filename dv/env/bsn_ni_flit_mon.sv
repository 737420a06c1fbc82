// bsn_ni_flit_mon: flit monitor of one network-interface link (initiator or target NI, in or
// out) on a bsn_tb_flit_if that a bound probe copies from the NI's bsn_link_if port.
// Function: the link agents' monitor (bsn_link_mon) rebuilds the packets and checks their
// framing; as its listener this class checks every packet: VCs of the right virtual network
// for the direction; the head's packet type and vnet agree with the VC; mcast zero (multicast:
// below);
// on links leaving an NI the source is the NI's node and the route field is the XY output port
// at the first router; on links entering an NI the destination is the NI's node; requests go to
// target NIs and responses to initiator NIs; request length from the header (read: header flits
// only; write and atomic request: header flits plus len + 1 beats, AWATOP set only in an
// atomic request); read responses carry 1 to 16 beats; write
// responses are one flit. Credits: per VC, flits minus returned credits stays within 0 and
// VC_DEPTH, and is 0 when idle. It also samples the packet coverage.
// Node bypass (rm, the fabric's routing model): the route field of a packet leaving an NI is
// R(first, D, M) at the NI's first router (its own, or its bypass neighbour's when its router is
// the failed one), and with a failed router every request starts on VC 0 and every response on
// VC 2; while a written map is not yet applied, the old or the new map may explain a packet.
// Multicast (multicast specification): multicast packets leaving an initiator NI and entering an
// invalidation NI are checked as such (mcast_packet); a unicast write to an invalidation node is
// a copy of an unrolled multicast, allowed only under a fault map.
class bsn_ni_flit_mon extends bsn_link_pkg::bsn_link_listener;
  string name;
  virtual bsn_tb_flit_if vif;
  bsn_noc_cfg cfg;
  bsn_top_cov_base cov;
  bsn_tb_flit_port port;
  bsn_link_pkg::bsn_link_mon lmon;
  protected int credit_out[bsn_pkg::NUM_VCS];
  protected longint cyc;
  protected bit reset_seen;
  int unsigned n_pkts[4];
  int unsigned n_mcast;  // multicast packets
  int unsigned n_unrolled;  // unicast copies of unrolled multicasts
  bsn_route_model_pkg::bsn_route_model rm;

  function new(virtual bsn_tb_flit_if vif, bsn_noc_cfg cfg, bsn_top_cov_base cov);
    this.vif = vif;
    this.cfg = cfg;
    this.cov = cov;
    name = $sformatf("flit_mon.%s%0d.%s", vif.is_tgt ? "tgt" : "ini", vif.node,
                     vif.is_out ? "out" : "in");
    port = new(vif);
    lmon = new(name, int'(vif.node), port);
    lmon.listeners.push_back(this);
    clear();
  endfunction

  function void clear();
    foreach (credit_out[v]) credit_out[v] = 0;
    lmon.flush();
  endfunction

  protected function void err(string msg);
    bsn_tb_log::error(name, msg);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample ();
    end
  endtask

  function void sample ();
    cyc++;
    if (vif.rst === 1'b1) begin
      reset_seen = 1'b1;
      clear();
      return;
    end
    // Before its first reset a link carries whatever the flops started with.
    if (!reset_seen) return;
    if ($isunknown(vif.valid) || $isunknown(vif.crd_valid)) begin
      err("X on valid or crd_valid");
      return;
    end
    if (vif.crd_valid) begin
      credit_out[vif.crd_vc]--;
      if (credit_out[vif.crd_vc] < 0) err($sformatf("credit on VC %0d without a flit", vif.crd_vc));
    end
    if (vif.valid) begin
      credit_out[vif.vc]++;
      if (credit_out[vif.vc] > int'(vif.vc_depth))
        err($sformatf(
            "VC %0d: %0d flits without credit (depth %0d)", vif.vc, credit_out[vif.vc], vif.vc_depth
            ));
    end
    lmon.tick(1'b0, cyc);
  endfunction

  protected function int unsigned hdr_flits(bit is_req);
    return is_req ? bsn_pkg::req_hdr_flits(vif.flit_w) : 1;
  endfunction

  virtual function void on_packet(int link, bsn_link_pkg::bsn_link_pkt p);
    bsn_pkg::route_hdr_t         rt = bsn_link_pkg::get_hdr(p.data[0]);
    bit                          is_req = (p.vc < bsn_pkg::VCS_PER_VNET);
    bit                          exp_req = (vif.is_tgt != vif.is_out);
    int unsigned                 own_x = cfg.node_x(vif.node);
    int unsigned                 own_y = cfg.node_y(vif.node);
    int unsigned                 dst = rt.dst_y * cfg.mesh_x + rt.dst_x;
    int unsigned                 src = rt.src_y * cfg.mesh_x + rt.src_x;
    int unsigned                 nf = p.nflits();
    int unsigned                 hf = hdr_flits(is_req);
    bit                  [127:0] hdr = '0;
    bsn_pkg::req_hdr_t           h;
    if (is_req != exp_req)
      err($sformatf("packet on VC %0d, which is not a %s VC", p.vc, exp_req ? "request" : "response"
          ));
    if (rt.mcast || rt.pkt_type == bsn_pkg::PKT_MCAST_INV) begin
      mcast_packet(p, is_req);
      return;
    end
    if (rt.vnet != (is_req ? bsn_pkg::VNET_REQ : bsn_pkg::VNET_RSP))
      err($sformatf("head on VC %0d carries vnet %0d", p.vc, rt.vnet));
    if (is_req &&
        !(rt.pkt_type inside {bsn_pkg::PKT_RD_REQ, bsn_pkg::PKT_WR_REQ, bsn_pkg::PKT_ATOMIC_REQ}))
      err($sformatf("request VC %0d carries packet type %0d", p.vc, rt.pkt_type));
    if (!is_req && !(rt.pkt_type inside {bsn_pkg::PKT_RD_RSP, bsn_pkg::PKT_WR_RSP}))
      err($sformatf("response VC %0d carries packet type %0d", p.vc, rt.pkt_type));
    // hpar and tpar carry parity (error-protection document); the injection tests flip them, so
    // this monitor leaves their check to the routers, the NIs and the error log.
    if (rt.mcast) err("head with mcast set");
    if (rt.dst_x >= cfg.mesh_x || rt.dst_y >= cfg.mesh_y)
      err($sformatf("destination (%0d,%0d) outside the mesh", rt.dst_x, rt.dst_y));
    else if (cfg.node_table[dst].kind != (is_req ? bsn_pkg::NI_TGT : bsn_pkg::NI_INI) &&
             !unrolled_copy(
            rt, dst
        ))
      err($sformatf(
          "%s to node %0d, which has no %s NI",
          is_req ? "request" : "response",
          dst,
          is_req ? "target" : "initiator"
          ));
    if (vif.is_out) begin
      if (src != vif.node) err($sformatf("source node %0d, expected %0d", src, vif.node));
      check_first_hop(rt, p.vc, dst);
    end else if (dst != vif.node)
      err($sformatf("packet for node %0d delivered to node %0d", dst, vif.node));
    for (int unsigned k = 0; k < hf && k < nf; k++) hdr[k*vif.flit_w+:64] = p.data[k][63:0];
    if (vif.flit_w >= 128) hdr = p.data[0];
    h = bsn_pkg::req_hdr_t'(hdr);
    case (rt.pkt_type)
      bsn_pkg::PKT_RD_REQ:
      if (nf != hf) err($sformatf("read request of %0d flits, expected %0d", nf, hf));
      bsn_pkg::PKT_WR_REQ, bsn_pkg::PKT_ATOMIC_REQ: begin
        if (nf != hf + h.len + 1)
          err($sformatf(
              "write request of %0d flits, header len %0d needs %0d", nf, h.len, hf + h.len + 1));
        // An atomic request carries its AWATOP; a write request none.
        if ((rt.pkt_type == bsn_pkg::PKT_ATOMIC_REQ) != (h.atop != 0))
          err($sformatf("packet type %0d with atop %02h", rt.pkt_type, h.atop));
      end
      bsn_pkg::PKT_RD_RSP:
      if (nf < 2 || nf > 1 + bsn_pkg::MAX_PKT_BEATS)
        err($sformatf("read response of %0d flits", nf));
      bsn_pkg::PKT_WR_RSP: if (nf != 1) err($sformatf("write response of %0d flits", nf));
      default: ;
    endcase
    if (rt.pkt_type < 4) n_pkts[rt.pkt_type]++;
    cov.sample_flit(vif.is_tgt, vif.is_out, rt.pkt_type, p.vc, nf);
  endfunction

  // A unicast write to a node with an invalidation port: a copy of a multicast write, which the
  // initiator NIs unroll only while a fault map is applied (or announced).
  protected function bit unrolled_copy(bsn_pkg::route_hdr_t rt, int unsigned dst);
    if (rt.pkt_type != bsn_pkg::PKT_WR_REQ || !is_inv_node(dst)) return 1'b0;
    if (rm != null && (rm.any_failed() || rm.next_valid)) begin
      n_unrolled++;
      return 1'b1;
    end
    err($sformatf("unicast write to invalidation node %0d while no fault map is applied", dst));
    return 1'b1;
  endfunction

  protected function bit is_inv_node(int unsigned n);
    foreach (cfg.inv_nodes[k]) if (cfg.inv_nodes[k] == n) return 1'b1;
    return 1'b0;
  endfunction

  // A multicast packet (multicast specification, multicast packet): on a request VC with vnet 0
  // and route field zero, one header flit and len + 1 beats (len at most VC_DEPTH - 2), a
  // destination set of invalidation nodes. Leaving an initiator NI: its source is this node and
  // its port set is the XY port set of its destinations here (computed by the router checker's
  // own partition); none while a fault map is applied (the NI unrolls). Entering a target-side NI
  // (the invalidation NI): this node alone in its set and an empty port set.
  protected function void mcast_packet(bsn_link_pkg::bsn_link_pkt p, bit is_req);
    bsn_link_pkg::bsn_link_mcast_chk        mc = bsn_link_pkg::bsn_link_hop_chk::get().mc;
    bsn_pkg::mcast_route_hdr_t              rt = bsn_pkg::mcast_route_hdr_t'(p.data[0][23:0]);
    logic                            [15:0] m = mc.get_mask(p.data[0]);
    int unsigned                            len = p.data[0][63:62];
    int unsigned                            src = rt.src_y * cfg.mesh_x + rt.src_x;
    logic                            [15:0] inv = '0;
    logic                            [ 4:0] exp_ps;
    foreach (cfg.inv_nodes[k]) inv[cfg.inv_nodes[k]] = 1'b1;
    if (!is_req || rt.vnet != bsn_pkg::VNET_REQ || !rt.mcast ||
        rt.pkt_type != bsn_pkg::PKT_MCAST_INV || rt.route != bsn_pkg::PORT_L)
      err($sformatf(
          "multicast head %016h on VC %0d: type/vnet/mcast/route not %0d/0/1/0",
          p.data[0][63:0],
          p.vc,
          bsn_pkg::PKT_MCAST_INV
          ));
    if (len > vif.vc_depth - 2 || p.nflits() != len + 2)
      err($sformatf(
          "multicast packet of %0d flits with len %0d (VC depth %0d)", p.nflits(), len, vif.vc_depth
          ));
    if (m == 0 || (m & ~inv) != 0)
      err($sformatf("multicast destination set %04h, invalidation nodes %04h", m, inv));
    n_mcast++;
    if (!vif.is_tgt && vif.is_out) begin
      exp_ps = mc.port_set(int'(cfg.node_x(vif.node)), int'(cfg.node_y(vif.node)), m);
      if (src != vif.node) err($sformatf("multicast source node %0d, expected %0d", src, vif.node));
      if (rt.ports != exp_ps)
        err($sformatf(
            "multicast from node %0d to %04h with port set %s, the XY port set is %s",
            vif.node,
            m,
            mc.ports_str(
                rt.ports
            ),
            mc.ports_str(
                exp_ps
            )
            ));
      if (rm != null && rm.any_failed())
        err($sformatf("multicast packet to %04h while fault map %h is applied", m, rm.get_map()));
    end else if (vif.is_tgt && !vif.is_out) begin
      if (m != 16'(1) << vif.node || rt.ports != '0)
        err($sformatf(
            "multicast copy at node %0d with destinations %04h, port set %s",
            vif.node,
            m,
            mc.ports_str(
                rt.ports
            )
            ));
    end else err("multicast packet on a link that carries no requests of this direction");
  endfunction

  // Route field and VC of a packet leaving this NI: XY from its node with no routing model or an
  // empty map; else R at its first router and the layer-0 VC, under the map in force or the one
  // written and not yet applied.
  protected function void check_first_hop(bsn_pkg::route_hdr_t rt, bsn_pkg::vc_t vc,
                                          int unsigned dst);
    bsn_pkg::port_e r;
    bsn_pkg::vc_t   v;
    bit             vc_free;
    if (rm == null) begin
      r = bsn_pkg::xy_route(
          bsn_pkg::coord_t'(cfg.node_x(
              vif.node
          )),
          bsn_pkg::coord_t'(cfg.node_y(
              vif.node
          )),
          rt.dst_x,
          rt.dst_y
      );
      if (rt.route != r)
        err($sformatf(
            "route field %0d, the XY route from node %0d to node %0d is %0d",
            rt.route,
            vif.node,
            dst,
            r
            ));
      return;
    end
    // With the map empty the NI chooses the VC of its class (the first-release rules).
    rm.first_hop(rm.get_map(), vif.node, dst, vc, r, v);
    vc_free = !rm.any_failed();
    if (rt.route == r && (vc_free || vc == v)) return;
    if (rm.next_valid) begin
      bsn_pkg::port_e r2;
      bsn_pkg::vc_t   v2;
      rm.first_hop(rm.next_map, vif.node, dst, vc, r2, v2);
      if (rt.route == r2 && (rm.next_map == 0 || vc == v2)) return;
    end
    err($sformatf(
        {
          "route field %0d on VC %0d, node %0d to node %0d under fault map %h: R at the first ",
          "router is %0d on VC %0d"
        },
        rt.route,
        vc,
        vif.node,
        dst,
        rm.get_map(),
        r,
        v
        ));
  endfunction

  // At the end of a test: no packet open and every credit back.
  function void final_check();
    foreach (lmon.pkt_open[v])
    if (lmon.pkt_open[v]) err($sformatf("VC %0d: packet open at the end", v));
    foreach (credit_out[v])
    if (credit_out[v] != 0)
      err($sformatf("VC %0d: %0d credits not returned at the end", v, credit_out[v]));
  endfunction

  function int unsigned n_flits();
    return int'(lmon.flits);
  endfunction
endclass
