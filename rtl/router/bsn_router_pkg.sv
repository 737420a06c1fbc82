// bsn_router_pkg: definitions shared by the router sub-units (bsn_router and its parts).
// Function: VC and output-VC state encodings, router-internal sizes, port presence from the
// mesh position, the VC candidate filter, the lookahead route of a head flit, and the branch
// order and header rewrite of multicast replication.
// Latency: none (definitions only). Handshakes: none.
package bsn_router_pkg;
  import bsn_pkg::*;
  import bsn_byp_pkg::*;

  // Input VCs and output VCs of one router: NUM_PORTS positions x NUM_VCS (absent ports included,
  // they never request and are never free). Index = port * NUM_VCS + vc.
  localparam int unsigned NUM_IVCS = NUM_PORTS * NUM_VCS;

  // Input VC state.
  typedef enum logic [1:0] {
    VC_IDLE    = 2'd0,  // FIFO empty, no packet
    VC_ROUTING = 2'd1,  // queued head in its first cycle at the front: route read from the FIFO
    VC_WAIT_VC = 2'd2,  // head at the front requests VA from its registered route
    VC_ACTIVE  = 2'd3   // packet holds an output VC: flits request the switch
  } vc_state_e;

  // Output VC allocation state.
  typedef enum logic {
    OVC_FREE      = 1'b0,
    OVC_ALLOCATED = 1'b1
  } ovc_state_e;

  // Ports that exist at router (x, y) of a mesh_x x mesh_y mesh; L always.
  function automatic logic [NUM_PORTS-1:0] ports_built(int unsigned mesh_x, int unsigned mesh_y,
                                                       int unsigned x, int unsigned y);
    logic [NUM_PORTS-1:0] m;
    m         = '0;
    m[PORT_L] = 1'b1;
    m[PORT_N] = (y + 1 < mesh_y);
    m[PORT_E] = (x + 1 < mesh_x);
    m[PORT_S] = (y > 0);
    m[PORT_W] = (x > 0);
    return m;
  endfunction

  // Candidate output VCs of a head on input VC in_vc; non_xy: the selected port is a minimal port
  // other than the head's XY port. Request network: its own VC number. Response network: the
  // escape VC only for a packet on the escape VC (escape_only); otherwise escape and adaptive VCs
  // on the XY port and the adaptive VC alone on another minimal port.
  function automatic logic [NUM_VCS-1:0] vc_candidates(vc_t in_vc, logic non_xy, logic escape_only);
    logic [NUM_VCS-1:0] m;
    m = '0;
    if (in_vc < vc_t'(VCS_PER_VNET)) begin
      m[in_vc] = 1'b1;
    end else if (escape_only) begin
      m[VC_RSP_ESCAPE] = 1'b1;
    end else if (!non_xy) begin
      m[VC_RSP_ESCAPE]   = 1'b1;
      m[VC_RSP_ADAPTIVE] = 1'b1;
    end else begin
      m[VC_RSP_ADAPTIVE] = 1'b1;
    end
    return m;
  endfunction

  // Candidate output VC of a head while a fault map is applied: its own VC, except that a head
  // on a layer-0 VC (VC 0 or VC 2) making a Y-to-X turn (turn) moves to the layer-1 VC of its
  // virtual network (VC 1 or VC 3). No adaptive choice.
  function automatic logic [NUM_VCS-1:0] layer_candidates(vc_t in_vc, logic turn);
    logic [NUM_VCS-1:0] m;
    m = '0;
    if (turn && (in_vc == VC_REQ_NORMAL)) begin
      m[VC_REQ_HIGH] = 1'b1;
    end else if (turn && (in_vc == VC_RSP_ESCAPE)) begin
      m[VC_RSP_ADAPTIVE] = 1'b1;
    end else begin
      m[in_vc] = 1'b1;
    end
    return m;
  endfunction

  // Output VCs that input VC k (index port * NUM_VCS + vc) may ever request, over every selected
  // port and fault map (a constant per pair; it sizes the second-stage arbiters of the VC
  // allocator). The layer switch comes only from heads that entered on N or S.
  function automatic bit vc_may_request(int unsigned k, vc_t out_vc);
    logic        [NUM_VCS-1:0] m;
    logic                      esc;
    vc_t                       in_vc;
    int unsigned               in_port;
    in_vc = vc_t'(k % NUM_VCS);
    in_port = k / NUM_VCS;
    esc = (in_vc == VC_RSP_ESCAPE);
    m = vc_candidates(in_vc, 1'b0, esc) | vc_candidates(in_vc, 1'b1, esc) |
        layer_candidates(in_vc, 1'b0);
    if ((in_port == int'(PORT_N)) || (in_port == int'(PORT_S))) begin
      m = m | layer_candidates(in_vc, 1'b1);
    end
    return m[out_vc];
  endfunction

  // Number of input VCs of the router that may request output VC out_vc (at one output port).
  function automatic int unsigned vc_requesters(vc_t out_vc);
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k < NUM_IVCS; k++) begin
      if (vc_may_request(k, out_vc)) n++;
    end
    return n;
  endfunction

  // Input VC index of the j-th requester of output VC out_vc (in input VC index order).
  function automatic int unsigned vc_requester(vc_t out_vc, int unsigned j);
    int unsigned n;
    n = 0;
    for (int unsigned k = 0; k < NUM_IVCS; k++) begin
      if (vc_may_request(k, out_vc)) begin
        if (n == j) return k;
        n++;
      end
    end
    return 0;
  endfunction

  // Position of input VC k among the requesters of output VC out_vc (valid when it may request).
  function automatic int unsigned vc_requester_pos(vc_t out_vc, int unsigned k);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < k; i++) begin
      if (vc_may_request(i, out_vc)) n++;
    end
    return n;
  endfunction

  // One-hot decode of a port number (compare per position, no variable bit select).
  function automatic logic [NUM_PORTS-1:0] port_onehot(port_e p);
    logic [NUM_PORTS-1:0] m;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      m[i] = (p == port_e'(i));
    end
    return m;
  endfunction

  // One-hot decode of a VC number.
  function automatic logic [NUM_VCS-1:0] vc_onehot(vc_t v);
    logic [NUM_VCS-1:0] m;
    for (int unsigned i = 0; i < NUM_VCS; i++) begin
      m[i] = (v == vc_t'(i));
    end
    return m;
  endfunction

  // Lookahead routes of a head at router (cur_x, cur_y) toward (dst_x, dst_y): the XY route at
  // the neighbour behind the productive x port and behind the productive y port (PORT_L when
  // there is no such direction).
  function automatic port_e lookahead_x(coord_t cur_x, coord_t cur_y, coord_t dst_x, coord_t dst_y);
    if (dst_x > cur_x) return xy_route_next(cur_x, cur_y, PORT_E, dst_x, dst_y);
    if (dst_x < cur_x) return xy_route_next(cur_x, cur_y, PORT_W, dst_x, dst_y);
    return PORT_L;
  endfunction

  function automatic port_e lookahead_y(coord_t cur_x, coord_t cur_y, coord_t dst_x, coord_t dst_y);
    if (dst_y > cur_y) return xy_route_next(cur_x, cur_y, PORT_N, dst_x, dst_y);
    if (dst_y < cur_y) return xy_route_next(cur_x, cur_y, PORT_S, dst_x, dst_y);
    return PORT_L;
  endfunction

  // Lookahead route under an applied fault map: the route R at the neighbour behind the head's
  // route field (the head's output port; the map makes routing deterministic).
  function automatic port_e lookahead_fault(coord_t cur_x, coord_t cur_y, port_e route,
                                            coord_t dst_x, coord_t dst_y, byp_cfg_t f);
    return fault_route(next_x(cur_x, route), next_y(cur_y, route), dst_x, dst_y, f);
  endfunction

  // Route field of a head leaving on out_port, from its two lookahead routes. A head to the
  // local port keeps PORT_L.
  function automatic port_e outgoing_route(port_e out_port, port_e la_x, port_e la_y);
    case (out_port)
      PORT_E, PORT_W: return la_x;
      PORT_N, PORT_S: return la_y;
      default:        return PORT_L;
    endcase
  endfunction

  // Multicast replication (router document, Multicast replication). Branch order of the
  // pending-branch set: E, W, N, S, L.
  localparam int unsigned MC_BRANCHES = NUM_PORTS;
  localparam port_e MC_ORDER[MC_BRANCHES] = '{PORT_E, PORT_W, PORT_N, PORT_S, PORT_L};

  // First branch of a pending set in the branch order (PORT_L for an empty set).
  function automatic port_e mcast_first(logic [NUM_PORTS-1:0] pend);
    port_e r;
    r = PORT_L;
    for (int i = MC_BRANCHES - 1; i >= 0; i--) begin
      if (pend[MC_ORDER[i]]) r = MC_ORDER[i];
    end
    return r;
  endfunction

  // Branch that follows cur: the first pending port after cur in the cyclic branch order, cur
  // itself when no other is pending. The position of cur selects one of five constant orders.
  function automatic port_e mcast_after(logic [NUM_PORTS-1:0] pend, port_e cur);
    port_e r;
    r = cur;
    for (int i = 0; i < MC_BRANCHES; i++) begin
      if (cur == MC_ORDER[i]) begin
        for (int k = MC_BRANCHES - 1; k >= 1; k--) begin
          int j;
          j = i + k;
          if (j >= MC_BRANCHES) j = j - MC_BRANCHES;
          if (pend[MC_ORDER[j]]) r = MC_ORDER[j];
        end
      end
    end
    return r;
  endfunction

  // Exactly one port in the set.
  function automatic logic one_port(logic [NUM_PORTS-1:0] m);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      n += int'(m[i]);
    end
    return n == 1;
  endfunction

  // Header of a multicast head leaving router (cur_x, cur_y) on branch port b: the destination
  // set becomes the branch mask of b, the port set the one at the neighbour through b (zero for
  // the local port), the route field PORT_L. low is the head as the FIFO stores it, whose hpar
  // has the incoming route's parity taken out (bsn_hdr_check) and PORT_L adds none; hpar and
  // tpar are corrected for the changed port set and destination set, so a good header leaves
  // good and a bad one stays bad.
  function automatic logic [MCAST_HDR_USED_W-1:0] mcast_rewrite(int unsigned mesh_x, coord_t cur_x,
                                                                coord_t cur_y, port_e b,
                                                                logic [MCAST_HDR_USED_W-1:0] low);
    logic             [MCAST_HDR_USED_W-1:0] r;
    mcast_route_hdr_t                        rt;
    txn_hdr_t                                txn;
    mcast_mask_t                             mask;
    mcast_mask_t                             m;
    logic             [       NUM_PORTS-1:0] ps;
    rt = mcast_route_hdr_t'(low[ROUTE_HDR_W-1:0]);
    txn = txn_hdr_t'(low[ROUTE_HDR_W+:TXN_HDR_W]);
    mask = low[MCAST_MASK_LSB+:MCAST_MASK_W];
    m = mcast_branch_mask(mesh_x, cur_x, cur_y, b, mask);
    ps = (b == PORT_L) ? '0 : mcast_port_set(mesh_x, next_x(cur_x, b), next_y(cur_y, b), m);
    rt.hpar = rt.hpar ^ (^(rt.ports ^ ps));
    txn.tpar = txn.tpar ^ (^(mask ^ m));
    rt.route = PORT_L;
    rt.ports = ps;
    r = low;
    r[ROUTE_HDR_W-1:0] = rt;
    r[ROUTE_HDR_W+:TXN_HDR_W] = txn;
    r[MCAST_MASK_LSB+:MCAST_MASK_W] = m;
    return r;
  endfunction

endpackage
