// Bound checker of bsn_router_input (bound into every instance by bsn_router_bind.sv).
// VC state: only the transitions of the specification (IDLE -> WAIT_VC on a head write; ROUTING
// and WAIT_VC -> ACTIVE on a VA grant, ROUTING -> WAIT_VC without one; a VC leaves ACTIVE before
// its tail's read only into ROUTING, exactly for a tail read with a flit behind it, and at the
// tail's read only toward IDLE or WAIT_VC with no flit behind); IDLE only with an empty FIFO;
// WAIT_VC only with a head at the front, ROUTING with a head behind the tail being read; VA
// grants only to VCs that request VA; switch grants only to ACTIVE VCs or with a VA grant.
// FIFO: no write into a full VC FIFO (unless it is read in the same cycle), no read of an empty
// one, occupancy equal to the reference count.
// Flits: a reference buffer per VC holds the flits written and not yet read. A flit granted in
// cycle g is read in g+1: the switch-traversal output then equals the oldest buffered flit (the
// route field and hpar of a head excepted, which the router rewrites, keeping the parity of the
// routing bits), so no flit is lost, duplicated or reordered. In a tail's read cycle the VC is granted only for the head behind it (ROUTING).
// Credits: one credit in the cycle after every grant, for the VC granted, and none otherwise.
// Routing (header of the requesting head: the front, or the entry behind it in ROUTING): a head
// on the adaptive VC requests only a productive port, its XY port under escape fallback or in
// ROUTING; every other head requests its XY port; a head on the escape VC is granted only the
// escape VC; a head leaves with the XY route at the next router behind its allocated port. The
// XY port of a head is its route field as it arrived, or, for a field that names no port built
// here, the route filter's port (error-protection document, header protection; router document,
// node bypass): the route toward the destination limited to the mesh, R(C, D, M) while a fault
// map is applied, and PORT_L where that port is not built.
// Multicast packets are checked by bsn_router_mcast_chk (instantiated here, u_mcast): this
// checker's reference buffer frees a multicast flit only at its last branch's read, compares and
// credits only the reads of other flits, and its state, routing and credit-VC checks of a VC are
// off while that VC holds a multicast flit.
// Checks start after the first reset and are off while rst is high. Next-cycle properties are
// written |-> ##1 (Verilator 5.052 mis-evaluates |=> on a net declared in a generate loop).
module bsn_router_input_chk
  import bsn_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned MESH_X   = 4,
    parameter int unsigned MESH_Y   = 4,
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4
) (
    input logic                                clk,
    input logic                                rst,
    // Position of the router (its straps)
    input coord_t                              tile_x,
    input coord_t                              tile_y,
    // Node bypass: applied fault configuration (with on, routes are the fault-aware R)
    input byp_cfg_t                            fault_cfg,
    // Input link (read only)
    input logic                                in_valid,
    input flit_type_e                          in_ftype,
    input vc_t                                 in_vc,
    input logic       [            FLIT_W-1:0] in_data,
    input logic       [          FLIT_W/8-1:0] in_side,
    input logic                                crd_valid,
    input vc_t                                 crd_vc,
    // VC state and occupancy
    input vc_state_e                           vc_state [NUM_VCS],
    input logic       [$clog2(VC_DEPTH+1)-1:0] vc_count [NUM_VCS],
    // Allocation
    input logic       [           NUM_VCS-1:0] va_req,
    input port_e                               req_port [NUM_VCS],
    input logic       [           NUM_VCS-1:0] va_gnt,
    input vc_t                                 va_gnt_vc[NUM_VCS],
    input logic       [           NUM_VCS-1:0] esc_fb,
    input logic                                sa_gnt,
    input logic       [           NUM_VCS-1:0] sa_gnt_vc,
    // Switch traversal output
    input flit_type_e                          st_ftype,
    input logic       [            FLIT_W-1:0] st_data,
    input logic       [          FLIT_W/8-1:0] st_side
);

  localparam int unsigned SideW = FLIT_W / 8;
  localparam int unsigned CountW = $clog2(VC_DEPTH + 1);
  localparam int unsigned EntryW = 2 + SideW + FLIT_W;
  localparam int unsigned RefDepth = VC_DEPTH + 1;
  localparam int unsigned PtrW = $clog2(RefDepth);
  localparam int unsigned RefCntW = $clog2(RefDepth + 1);

  typedef logic [EntryW-1:0] entry_t;

  // The route a head requests here: its route field when that names a built port, else the route
  // filter's replacement (see the header).
  function automatic port_e filtered_route(route_hdr_t h);
    logic   [NUM_PORTS-1:0] built;
    coord_t                 lx;
    coord_t                 ly;
    port_e                  r;
    built = ports_built(MESH_X, MESH_Y, int'(tile_x), int'(tile_y));
    if ((int'(h.route) < NUM_PORTS) && built[h.route]) return h.route;
    lx = (int'(h.dst_x) > int'(MESH_X) - 1) ? coord_t'(MESH_X - 1) : h.dst_x;
    ly = (int'(h.dst_y) > int'(MESH_Y) - 1) ? coord_t'(MESH_Y - 1) : h.dst_y;
    r  = bsn_byp_pkg::fault_route(tile_x, tile_y, lx, ly, fault_cfg);
    return built[r] ? r : PORT_L;
  endfunction

  bit                                reset_seen;
  entry_t                            ref_mem    [NUM_VCS] [RefDepth];
  logic   [NUM_VCS-1:0][   PtrW-1:0] ref_rd;
  logic   [NUM_VCS-1:0][   PtrW-1:0] ref_wr;
  logic   [NUM_VCS-1:0][RefCntW-1:0] ref_cnt;
  logic   [NUM_VCS-1:0]              rd_vc;
  entry_t                            ref_front  [NUM_VCS];
  entry_t                            ref_next   [NUM_VCS];
  port_e                             alloc_port [NUM_VCS];

  initial reset_seen = 1'b0;

  // Multicast packets: their own checker and its service model.
  logic [NUM_VCS-1:0] mc_rd;
  logic [NUM_VCS-1:0] mc_pop;
  logic [NUM_VCS-1:0] mc_any;

  bsn_router_mcast_chk #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .FLIT_W  (FLIT_W),
      .VC_DEPTH(VC_DEPTH)
  ) u_mcast (
      .clk      (clk),
      .rst      (rst),
      .tile_x   (tile_x),
      .tile_y   (tile_y),
      .in_valid (in_valid),
      .in_ftype (in_ftype),
      .in_vc    (in_vc),
      .in_data  (in_data),
      .in_side  (in_side),
      .crd_valid(crd_valid),
      .crd_vc   (crd_vc),
      .vc_state (vc_state),
      .vc_count (vc_count),
      .va_req   (va_req),
      .req_port (req_port),
      .va_gnt   (va_gnt),
      .sa_gnt   (sa_gnt),
      .sa_gnt_vc(sa_gnt_vc),
      .st_ftype (st_ftype),
      .st_data  (st_data),
      .st_side  (st_side),
      .mc_rd    (mc_rd),
      .mc_pop   (mc_pop),
      .mc_any   (mc_any)
  );

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] p);
    return (p == PtrW'(RefDepth - 1)) ? '0 : p + PtrW'(1);
  endfunction

  // Route field and hpar of a head are rewritten; everything else must match.
  function automatic entry_t route_mask();
    route_hdr_t m;
    m       = '0;
    m.route = port_e'(3'b111);
    m.hpar  = 1'b1;
    return entry_t'(m);
  endfunction

  // Reference buffers; a granted flit is read in the next cycle.
  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      rd_vc      <= '0;
      ref_rd     <= '0;
      ref_wr     <= '0;
      ref_cnt    <= '0;
    end else begin
      rd_vc <= sa_gnt ? sa_gnt_vc : '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic do_rd;
        logic do_wr;
        if (va_gnt[v]) alloc_port[v] <= req_port[v];
        do_rd = rd_vc[v] && (ref_cnt[v] != '0) && (!mc_rd[v] || mc_pop[v]);
        do_wr = in_valid && (in_vc == vc_t'(v)) && (ref_cnt[v] != RefCntW'(RefDepth));
        if (do_rd) ref_rd[v] <= next_ptr(ref_rd[v]);
        if (do_wr) begin
          ref_mem[v][ref_wr[v]] <= {in_ftype, in_side, in_data};
          ref_wr[v]             <= next_ptr(ref_wr[v]);
        end
        ref_cnt[v] <= ref_cnt[v] + RefCntW'(do_wr) - RefCntW'(do_rd);
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      ref_front[v] = ref_mem[v][ref_rd[v]];
      ref_next[v]  = ref_mem[v][next_ptr(ref_rd[v])];
    end
  end

  // The flit expected on the switch-traversal output in this cycle.
  entry_t expect_st;
  logic   expect_valid;
  logic   expect_head;

  always_comb begin
    expect_st    = '0;
    expect_valid = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (rd_vc[v] && (ref_cnt[v] != '0) && !mc_rd[v]) begin
        expect_st    = ref_front[v];
        expect_valid = 1'b1;
      end
    end
  end

  assign expect_head = flit_is_head(flit_type_e'(expect_st[EntryW-1-:2]));

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // One-hot grant select.
  a_gnt_onehot :
  assert property (sa_gnt |-> $onehot(sa_gnt_vc))
  else $error("bsn_router_input_chk: switch grant VC select not one-hot");

  // Flits: the flit read equals the oldest written flit.
  a_flit_order :
  assert property (expect_valid |->
      (({st_ftype, st_side, st_data} ^ expect_st) & ~(expect_head ? route_mask() : '0)) == '0)
  else $error("bsn_router_input_chk: flit read differs from the oldest flit written");

  // Header protection: the rewritten hpar keeps the parity of the routing bits as it came in
  // (good stays good, a header error stays visible downstream).
  a_hpar_kept :
  assert property (expect_valid && expect_head |->
      (^st_data[ROUTE_HDR_W-1:0]) == (^expect_st[ROUTE_HDR_W-1:0]))
  else $error("bsn_router_input_chk: outgoing head changed the parity of its routing bits");

  // Credits: exactly one per grant, one cycle later (a multicast flit: its checker).
  a_credit_after_grant :
  assert property (sa_gnt |-> ##1 (crd_valid || (mc_rd != '0)))
  else $error("bsn_router_input_chk: no credit after a grant");
  a_credit_only_after_grant :
  assert property (!sa_gnt |-> ##1 !crd_valid)
  else $error("bsn_router_input_chk: credit without a grant");

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic push;
    logic gnt;
    logic pop;
    logic pop_tail;
    logic push_head;
    logic front_head;
    logic next_head;
    logic behind;
    assign push = in_valid && (in_vc == vc_t'(v));
    assign push_head = push && flit_is_head(in_ftype);
    assign gnt = sa_gnt && sa_gnt_vc[v];
    assign pop = rd_vc[v];
    assign front_head = (ref_cnt[v] != '0) && flit_is_head(flit_type_e'(ref_front[v][EntryW-1-:2]));
    assign behind = ref_cnt[v] > RefCntW'(1);
    assign next_head = behind && flit_is_head(flit_type_e'(ref_next[v][EntryW-1-:2]));
    // The VC holds a multicast flit, or a multicast head is written into it.
    logic             mc_vc;
    mcast_route_hdr_t in_mc_hdr;
    assign in_mc_hdr = mcast_route_hdr_t'(in_data[ROUTE_HDR_W-1:0]);
    assign mc_vc = mc_any[v] || (push_head && in_mc_hdr.mcast);
    assign pop_tail = pop && (ref_cnt[v] != '0) && flit_is_tail(
        flit_type_e'(ref_front[v][EntryW-1-:2])
    );

    a_credit_vc :
    assert property (gnt |-> ##1 (crd_vc == vc_t'(v)) || mc_rd[v])
    else $error("bsn_router_input_chk: credit for the wrong VC (granted VC %0d)", v);

    // FIFO bounds and occupancy.
    a_no_overflow :
    assert property (push && !pop |-> vc_count[v] != CountW'(VC_DEPTH))
    else $error("bsn_router_input_chk: write into the full FIFO of VC %0d", v);
    a_no_underflow :
    assert property (pop |-> vc_count[v] != '0)
    else $error("bsn_router_input_chk: read of the empty FIFO of VC %0d", v);
    a_no_lost_read :
    assert property (pop |-> ref_cnt[v] != '0)
    else $error("bsn_router_input_chk: VC %0d read with no flit written", v);
    a_count_ref :
    assert property (RefCntW'(vc_count[v]) == ref_cnt[v])
    else
      $error(
          "bsn_router_input_chk: VC %0d occupancy %0d, reference %0d", v, vc_count[v], ref_cnt[v]
      );
    a_no_grant_after_tail :
    assert property (!mc_vc && pop_tail && gnt |-> (vc_state[v] == VC_ROUTING) && va_gnt[v])
    else $error("bsn_router_input_chk: VC %0d granted other than its next head at its tail", v);
    // The head behind a tail requests allocation in the tail's read cycle.
    a_routing_at_tail :
    assert property (!mc_vc && pop_tail && behind |-> vc_state[v] == VC_ROUTING)
    else $error("bsn_router_input_chk: VC %0d head behind a tail not in ROUTING", v);
    a_routing_cond :
    assert property (!mc_vc && vc_state[v] == VC_ROUTING |-> pop_tail && next_head)
    else $error("bsn_router_input_chk: VC %0d in ROUTING without a tail read and a head behind", v);

    // State invariants.
    a_idle_empty :
    assert property (vc_state[v] == VC_IDLE |-> vc_count[v] == '0)
    else $error("bsn_router_input_chk: VC %0d IDLE with flits in its FIFO", v);
    a_head_waits :
    assert property (vc_state[v] == VC_WAIT_VC |-> front_head)
    else $error("bsn_router_input_chk: VC %0d waits for VA without a head at the front", v);
    a_va_req :
    assert property (!mc_vc |-> va_req[v] == (vc_state[v] inside {VC_ROUTING, VC_WAIT_VC}))
    else $error("bsn_router_input_chk: VC %0d VA request inconsistent with its state", v);
    a_va_gnt_req :
    assert property (va_gnt[v] |-> va_req[v])
    else $error("bsn_router_input_chk: VA grant to VC %0d without a request", v);
    a_gnt_state :
    assert property (!mc_vc && gnt |-> (vc_state[v] == VC_ACTIVE) || va_gnt[v])
    else $error("bsn_router_input_chk: VC %0d granted without an output VC", v);

    // State transitions.
    a_idle_next :
    assert property (!mc_vc && vc_state[v] == VC_IDLE
        |-> ##1 vc_state[v] inside {VC_IDLE, VC_WAIT_VC})
    else $error("bsn_router_input_chk: VC %0d left IDLE other than to WAIT_VC", v);
    a_idle_stay :
    assert property (!mc_vc && vc_state[v] == VC_IDLE && !push_head |-> ##1 vc_state[v] == VC_IDLE)
    else $error("bsn_router_input_chk: VC %0d left IDLE without a head", v);
    a_wait_stay :
    assert property (!mc_vc && vc_state[v] inside {VC_ROUTING, VC_WAIT_VC} && !va_gnt[v]
        |-> ##1 vc_state[v] == VC_WAIT_VC)
    else $error("bsn_router_input_chk: VC %0d left VA without a grant", v);
    a_va_to_active :
    assert property (!mc_vc && vc_state[v] inside {VC_ROUTING, VC_WAIT_VC} && va_gnt[v]
        |-> ##1 (vc_state[v] == VC_ACTIVE) || ((vc_state[v] == VC_ROUTING) && pop_tail))
    else $error("bsn_router_input_chk: VC %0d granted VA but not ACTIVE", v);
    a_active_stay :
    assert property (!mc_vc && vc_state[v] == VC_ACTIVE && !pop_tail
        |-> ##1 (vc_state[v] == VC_ACTIVE) || ((vc_state[v] == VC_ROUTING) && pop_tail))
    else $error("bsn_router_input_chk: VC %0d left ACTIVE before its tail", v);
    a_tail_ends :
    assert property (!mc_vc && vc_state[v] == VC_ACTIVE && pop_tail
        |-> !behind ##1 vc_state[v] != VC_ACTIVE)
    else $error("bsn_router_input_chk: VC %0d ACTIVE after its tail, or with a flit behind", v);

    // Routing of the head at the front (its header as written, from the reference buffer).
    route_hdr_t                 front_hdr;
    logic       [NUM_PORTS-1:0] prod;
    logic                       req_prod;
    logic                       req_xy;
    port_e                      exp_route;
    route_hdr_t                 st_hdr;
    // Header of the requesting head: the entry behind the front in ROUTING, else the front.
    assign front_hdr = route_hdr_t'((vc_state[v] == VC_ROUTING) ? ref_next[v][ROUTE_HDR_W-1:0] :
                                    ref_front[v][ROUTE_HDR_W-1:0]);
    assign prod = productive_ports(tile_x, tile_y, front_hdr.dst_x, front_hdr.dst_y);
    assign req_prod = (prod & port_onehot(req_port[v])) != '0;
    assign req_xy = (req_port[v] == filtered_route(front_hdr));
    // The head read leaves on the port its VA grant allocated; its header is the front's.
    route_hdr_t rd_hdr;
    assign rd_hdr = route_hdr_t'(ref_front[v][ROUTE_HDR_W-1:0]);
    assign exp_route = (alloc_port[v] == PORT_L) ? PORT_L : fault_cfg.on ? bsn_byp_pkg::fault_route(
        next_x(
            tile_x, alloc_port[v]
        ),
        next_y(
            tile_y, alloc_port[v]
        ),
        rd_hdr.dst_x,
        rd_hdr.dst_y,
        fault_cfg
    ) : xy_route_next(
        tile_x, tile_y, alloc_port[v], rd_hdr.dst_x, rd_hdr.dst_y
    );
    assign st_hdr = route_hdr_t'(st_data[ROUTE_HDR_W-1:0]);

    a_routing_xy :
    assert property (!mc_vc && vc_state[v] == VC_ROUTING |-> req_xy)
    else $error("bsn_router_input_chk: VC %0d requests another port than XY in ROUTING", v);
    // A packet leaves on the port it was allocated; its route field is the XY route there.
    a_route_out :
    assert property (!mc_vc && pop && front_head |-> st_hdr.route == exp_route)
    else $error("bsn_router_input_chk: VC %0d head leaves with a wrong route field", v);

    if (vc_t'(v) == VC_RSP_ADAPTIVE) begin : g_adaptive
      a_adaptive_productive :
      assert property (va_req[v] && !fault_cfg.on |-> req_prod)
      else $error("bsn_router_input_chk: adaptive head requests a port that is not productive");
      // With a fault map applied the response network is deterministic.
      a_adaptive_fault_route :
      assert property (va_req[v] && fault_cfg.on |-> req_xy)
      else $error("bsn_router_input_chk: adaptive head off its route field with a fault map");
      a_fallback_xy :
      assert property (va_req[v] && (vc_state[v] == VC_WAIT_VC) && esc_fb[v] |-> req_xy)
      else $error("bsn_router_input_chk: adaptive head in escape fallback off its XY port");
      c_nonxy :
      cover property (va_req[v] && !req_xy);
      c_nonxy_gnt :
      cover property (va_gnt[v] && !req_xy);
      c_fallback :
      cover property (va_req[v] && (vc_state[v] == VC_WAIT_VC) && esc_fb[v]);
    end else begin : g_xy
      a_xy_only :
      assert property (!mc_vc && va_req[v] |-> req_xy)
      else $error("bsn_router_input_chk: VC %0d head requests another port than XY", v);
    end

    if (vc_t'(v) == VC_RSP_ESCAPE) begin : g_escape
      a_escape_stays :
      assert property (va_gnt[v] && !fault_cfg.on |-> va_gnt_vc[v] == VC_RSP_ESCAPE)
      else $error("bsn_router_input_chk: packet on the escape VC granted another output VC");
      // With a fault map applied: VC 2 (layer 0) or, at a Y-to-X turn, VC 3 (layer 1).
      a_escape_layers :
      assert property (va_gnt[v] && fault_cfg.on |-> va_gnt_vc[v] inside {VC_RSP_ESCAPE,
                                                                          VC_RSP_ADAPTIVE})
      else $error("bsn_router_input_chk: packet on VC 2 granted a request VC");
    end

    c_routing :
    cover property (vc_state[v] == VC_ROUTING);
    c_routing_to_active :
    cover property (vc_state[v] == VC_ROUTING && va_gnt[v]);
    c_tail_head_same_cycle :
    cover property (pop_tail && push_head && (vc_count[v] == CountW'(1)));
  end

endmodule
