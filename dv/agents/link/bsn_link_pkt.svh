// bsn_link_pkt: one packet on the flit links (transaction of the link agents).
// Fields: source and destination coordinates, virtual network, VC, QoS level, packet type and
// the flits (payload and sideband of every flit; the head carries bsn_pkg::route_hdr_t in its
// low bits and the testbench packet id just above). The route field is the output port at the
// first router that receives the packet. A multicast packet (set_mcast) has the multicast head
// and its destination set instead of destination coordinates. The checking fields (exp_sink,
// exp_route, and a multicast packet's expected copies) are filled by the environment that
// creates the packet; the time stamps by the driver and scoreboard.
class bsn_link_pkt;
  static int unsigned next_id = 1;

  int unsigned id;
  coord_t src_x;
  coord_t src_y;
  coord_t dst_x;
  coord_t dst_y;
  vnet_e vnet;
  vc_t vc;  // VC at injection
  logic [QOS_LEVEL_W-1:0] qos;
  pkt_type_e pkt_type;
  port_e route;  // route field at the first router
  int unsigned flit_w;
  flit_data_t data[];
  flit_side_t side[];

  // Expected delivery: sink link index and route field of the head there.
  int exp_sink = -1;
  port_e exp_route = PORT_L;
  // A second allowed sink (an adaptive response at a router with two productive ports: the
  // non-XY one, reached only on the adaptive VC) and the route field expected there.
  int exp_sink_alt = -1;
  port_e exp_route_alt = PORT_L;
  // Multicast packet (PKT_MCAST_INV, mcast_hdr_t head): its destination set and, filled by the
  // environment that creates it, the expected copies: per branch the sink link and the whole
  // head expected there (destination set and port set rewritten, route field zero, hpar for
  // them); every other flit is expected unchanged.
  bit mcast = 1'b0;
  logic [MCAST_MASK_W-1:0] dst_set;
  int mc_sink[$];
  flit_data_t mc_head[$];
  // Arrival of every copy (head and tail cycles, -1 until it arrives; set by the scoreboard).
  longint mc_arr_cycle[$];
  longint mc_arr_tail[$];
  // The VC expected at the sink when the environment computes it (node bypass: the layer rule of
  // the routing model); -1 leaves the first-release VC rules of the scoreboard.
  int exp_vc = -1;
  // Injection link (set by the driver) and time stamps (cycles on the link).
  int inj_link = -1;
  longint inj_cycle = -1;  // head sent
  longint inj_tail_cycle = -1;  // tail sent
  // Delivery, as seen by a monitor (on a received copy) or recorded by the scoreboard.
  int arr_link = -1;
  vc_t arr_vc;
  port_e arr_route;
  longint arr_cycle = -1;  // head received
  longint arr_tail_cycle = -1;  // tail received
  flit_type_e arr_ftype[];
  longint arr_fcycle[];  // cycle of every received flit
  bit delivered = 1'b0;

  function new();
    id = next_id++;
  endfunction

  function int unsigned nflits();
    return data.size();
  endfunction

  // Random packet from a source node within the knobs of cfg. The caller's dst_mask must hold
  // at least one node.
  function void randomize_pkt(bsn_link_pkt_cfg cfg, coord_t sx, coord_t sy);
    int unsigned cand[$];
    int unsigned vcs [$];
    int unsigned d;
    int unsigned len;
    for (int unsigned n = 0; n < cfg.mesh_x * cfg.mesh_y; n++) begin
      if (cfg.dst_mask[n]) cand.push_back(n);
    end
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (cfg.vc_mask[v]) vcs.push_back(v);
    end
    if (cand.size() == 0 || vcs.size() == 0) begin
      tb_error("bsn_link_pkt: empty destination or VC set");
      return;
    end
    d   = cand[$urandom_range(cand.size()-1)];
    len = $urandom_range(cfg.len_max, cfg.len_min);
    set_fields(sx, sy, coord_t'(d % cfg.mesh_x), coord_t'(d / cfg.mesh_x), vc_t'(vcs[$urandom_range(
               vcs.size()-1)]), (QOS_LEVEL_W)'($urandom_range(cfg.qos_max, cfg.qos_min)), len,
               cfg.flit_w);
  endfunction

  // Directed packet: every field given; payload and sideband random.
  function void set_fields(coord_t sx, coord_t sy, coord_t dx, coord_t dy, vc_t v,
                           logic [QOS_LEVEL_W-1:0] q, int unsigned len, int unsigned w);
    src_x = sx;
    src_y = sy;
    dst_x = dx;
    dst_y = dy;
    vc    = v;
    vnet  = vnet_e'(v / VCS_PER_VNET);
    qos   = q;
    if (vnet == VNET_REQ) pkt_type = (len == 1) ? PKT_RD_REQ : PKT_WR_REQ;
    else pkt_type = (len == 1) ? PKT_WR_RSP : PKT_RD_RSP;
    route  = xy_route(sx, sy, dx, dy);
    flit_w = w;
    build_flits(len);
  endfunction

  function route_hdr_t hdr();
    route_hdr_t h;
    h.mcast    = 1'b0;
    h.src_y    = src_y;
    h.src_x    = src_x;
    h.dst_y    = dst_y;
    h.dst_x    = dst_x;
    h.route    = route;
    h.qos      = qos;
    h.vnet     = vnet;
    h.pkt_type = pkt_type;
    // hpar: even parity of the other routing bits (error-protection document).
    h.hpar     = ^h[ROUTE_HDR_W-2:0];
    return h;
  endfunction

  function void build_flits(int unsigned len);
    data = new[len];
    side = new[len];
    for (int unsigned i = 0; i < len; i++) begin
      data[i] = rand_data(flit_w);
      side[i] = flit_side_t'(rand_data(flit_w / 8));
    end
    data[0][ROUTE_HDR_W-1:0]      = hdr();
    data[0][PKT_ID_LSB+:PKT_ID_W] = id;
  endfunction

  // Directed multicast packet from (sx, sy) on request VC v: destination set set, port set
  // ports at the first router, QoS q, beats W beats (the head and beats flits); transaction
  // fields carry the packet id, slot offset random; payload and sideband random. The head
  // takes the low 64 bits of the flit (bits above zero).
  function void set_mcast(coord_t sx, coord_t sy, logic [MCAST_MASK_W-1:0] set,
                          logic [NUM_PORTS-1:0] ports, vc_t v, logic [QOS_LEVEL_W-1:0] q,
                          int unsigned beats, int unsigned w);
    mcast_hdr_t h;
    if (id >= (1 << MC_PKT_ID_W)) tb_error($sformatf("bsn_link_pkt: id %0d too wide", id));
    mcast    = 1'b1;
    dst_set  = set;
    src_x    = sx;
    src_y    = sy;
    dst_x    = '0;
    dst_y    = '0;
    vc       = v;
    vnet     = VNET_REQ;
    qos      = q;
    pkt_type = PKT_MCAST_INV;
    route    = PORT_L;
    flit_w   = w;
    build_flits(beats + 1);
    h             = '0;
    h.rt.pkt_type = PKT_MCAST_INV;
    h.rt.vnet     = VNET_REQ;
    h.rt.qos      = q;
    h.rt.route    = PORT_L;
    h.rt.ports    = ports;
    h.rt.src_x    = sx;
    h.rt.src_y    = sy;
    h.rt.mcast    = 1'b1;
    h.txn         = txn_hdr_t'(mc_id_txn(id));
    h.dst_mask    = set;
    h.ofs         = (MCAST_OFS_W)'($urandom());
    h.len         = (MCAST_LEN_W)'(beats - 1);
    data[0]       = mc_fix_hpar(mc_fix_tpar(flit_data_t'(h[MCAST_HDR_USED_W-1:0])));
  endfunction

  // A multicast head with its destination set and port set replaced, the route field zero and
  // hpar and tpar regenerated (the rewrite corrects both; the heads sent are good): the head
  // expected on a branch.
  static function flit_data_t mc_branch_head(flit_data_t d, logic [MCAST_MASK_W-1:0] set,
                                             logic [NUM_PORTS-1:0] ports);
    mcast_route_hdr_t r;
    r                               = mcast_route_hdr_t'(d[ROUTE_HDR_W-1:0]);
    r.ports                         = ports;
    r.route                         = PORT_L;
    d[ROUTE_HDR_W-1:0]              = r;
    d[MCAST_MASK_LSB+:MCAST_MASK_W] = set;
    return mc_fix_hpar(mc_fix_tpar(d));
  endfunction

  // tpar: even parity of the header bits above the routing fields but tpar itself (a multicast
  // header uses the low 64 bits; error-protection document).
  static function flit_data_t mc_fix_tpar(flit_data_t d);
    d[bsn_ras_pkg::TPAR_BIT] = 1'b0;
    d[bsn_ras_pkg::TPAR_BIT] = ^d[MCAST_HDR_USED_W-1:ROUTE_HDR_W];
    return d;
  endfunction

  // hpar: even parity of the other routing bits (error-protection document).
  static function flit_data_t mc_fix_hpar(flit_data_t d);
    d[ROUTE_HDR_W-1] = ^d[ROUTE_HDR_W-2:0];
    return d;
  endfunction

  // Compares a received multicast copy with the expected copy k: flit count and types, the
  // whole head against mc_head[k], every other payload and sideband bit. why explains.
  function bit compare_copy(bsn_link_pkt act, int k, output string why);
    why = "";
    if (act.data.size() != data.size()) begin
      why = $sformatf("%0d flits, expected %0d", act.data.size(), data.size());
      return 1'b0;
    end
    foreach (data[i]) begin
      flit_data_t e;
      e = (i == 0) ? mc_head[k] : data[i];
      if (act.arr_ftype.size() == data.size() && act.arr_ftype[i] != ftype_of(i)) begin
        why = $sformatf("flit %0d type %s, expected %s", i, act.arr_ftype[i].name(),
                        ftype_of(i).name());
        return 1'b0;
      end
      if (mask_width(act.data[i], flit_w) != mask_width(e, flit_w)) begin
        why = $sformatf("flit %0d data %h, expected %h", i, act.data[i], e);
        return 1'b0;
      end
      if (act.side[i] != side[i]) begin
        why = $sformatf("flit %0d sideband %h, expected %h", i, act.side[i], side[i]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Rewrites the route field of the head (the route at the first router).
  function void set_first_route(port_e r);
    route   = r;
    data[0] = set_route(data[0], r);
  endfunction

  function flit_type_e ftype_of(int unsigned i);
    if (data.size() == 1) return FLIT_HEAD_TAIL;
    if (i == 0) return FLIT_HEAD;
    if (i == data.size() - 1) return FLIT_TAIL;
    return FLIT_BODY;
  endfunction

  // Packet rebuilt from the flits a monitor saw (head first).
  static function bsn_link_pkt from_flits(ref link_flit_t f[$], input int unsigned w,
                                          input int link);
    bsn_link_pkt p;
    route_hdr_t  h;
    p = new();
    next_id--;  // a received copy takes no new id
    h          = get_hdr(f[0].data);
    p.id       = get_pkt_id(f[0].data);
    p.src_x    = h.src_x;
    p.src_y    = h.src_y;
    p.dst_x    = h.dst_x;
    p.dst_y    = h.dst_y;
    p.vnet     = h.vnet;
    p.qos      = h.qos;
    p.pkt_type = h.pkt_type;
    p.route    = h.route;
    p.mcast    = is_mcast_head(f[0].data);
    if (p.mcast) p.dst_set = f[0].data[MCAST_MASK_LSB+:MCAST_MASK_W];
    p.flit_w     = w;
    p.data       = new[f.size()];
    p.side       = new[f.size()];
    p.arr_ftype  = new[f.size()];
    p.arr_fcycle = new[f.size()];
    foreach (f[i]) begin
      p.arr_fcycle[i] = f[i].cycle;
      p.data[i]       = f[i].data;
      p.side[i]       = f[i].side;
      p.arr_ftype[i]  = f[i].ftype;
    end
    p.vc             = f[0].vc;
    p.arr_vc         = f[0].vc;
    p.arr_route      = h.route;
    p.arr_link       = link;
    p.arr_cycle      = f[0].cycle;
    p.arr_tail_cycle = f[f.size()-1].cycle;
    return p;
  endfunction

  // Compares a received copy with this packet: flit count and types, every payload and
  // sideband bit, the head except its route field and hpar, which must give the head even
  // routing parity. Returns 1 when equal; why explains.
  function bit compare(bsn_link_pkt act, output string why);
    why = "";
    if (act.data.size() != data.size()) begin
      why = $sformatf("%0d flits, expected %0d", act.data.size(), data.size());
      return 1'b0;
    end
    // Every router corrects hpar for its route rewrite: a head arrives with even routing parity.
    if (^act.data[0][ROUTE_HDR_W-1:0] !== 1'b0) begin
      why = $sformatf("head routing bits %h have odd parity", act.data[0][ROUTE_HDR_W-1:0]);
      return 1'b0;
    end
    foreach (data[i]) begin
      flit_data_t e;
      flit_data_t a;
      e = (i == 0) ? set_route(data[i], PORT_L) : data[i];
      a = (i == 0) ? set_route(act.data[i], PORT_L) : act.data[i];
      if (act.arr_ftype.size() == data.size() && act.arr_ftype[i] != ftype_of(i)) begin
        why = $sformatf("flit %0d type %s, expected %s", i, act.arr_ftype[i].name(),
                        ftype_of(i).name());
        return 1'b0;
      end
      if (a != e) begin
        why = $sformatf("flit %0d data %h, expected %h", i, a, e);
        return 1'b0;
      end
      if (act.side[i] != side[i]) begin
        why = $sformatf("flit %0d sideband %h, expected %h", i, act.side[i], side[i]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function string sprint();
    if (mcast)
      return $sformatf(
          "multicast pkt %0d (%0d,%0d)->set %h vc %0d qos %0d %0d flits",
          id,
          src_x,
          src_y,
          dst_set,
          vc,
          qos,
          data.size()
      );
    return $sformatf(
        "pkt %0d (%0d,%0d)->(%0d,%0d) vc %0d qos %0d %0d flits",
        id,
        src_x,
        src_y,
        dst_x,
        dst_y,
        vc,
        qos,
        data.size()
    );
  endfunction
endclass
