// bsn_router: input-queued virtual-channel router of the mesh, five port positions (L, N, E, S, W).
// Function: per-VC input buffers with lookahead routing, header check and route filter
// (bsn_router_input, bsn_hdr_check), a separable input-first VC allocator with a centralized
// priority manager (bsn_vc_alloc, bsn_vc_prio_mgr), a speculative separable switch allocator with
// cooperation priority and QoS/age ranking (bsn_sw_alloc), and per output port the crossbar
// column, output VC state, credit counters and output register (bsn_router_output). Ports
// absent at the mesh edge (PORTS_BUILT) are not built. The coordinates are straps (tile_x,
// tile_y), so routers with the same ports are one module. Adaptive response routing: a
// congestion monitor per built output port and a route selector per adaptive input VC, both
// registered. Node bypass: with a fault map applied (fault_cfg.on) the lookahead is the
// fault-aware route and VC allocation follows the layer rule (router document, Node bypass and
// fault-aware routing), with no cycle added.
// Latency: zero-load head flit 3 cycles from in_link to out_link (buffer write with lookahead
// route; VC allocation with speculative switch allocation; switch traversal into the output
// register). Body flits skip VC allocation. A flit granted in cycle g leaves its buffer and
// returns its credit on in_link in g+1; a credit on out_link in cycle c may be used by a switch
// grant in c (one VC's credit loop between two routers is 5 cycles).
// Handshakes: credit-based, no ready: a flit is sent on an output VC only with a credit, and the
// sender upstream must hold one for every flit it sends. At most one flit per input port and
// per output port per cycle.
module bsn_router
  import bsn_pkg::*;
  import bsn_byp_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter logic [NUM_PORTS-1:0] PORTS_BUILT = '1,  // index = port_e; PORT_L always built
    parameter int unsigned FLIT_W = 128,
    parameter int unsigned VC_DEPTH = 4,
    parameter int unsigned SA_AGE_BOUND = 16
) (
    // Clock and synchronous reset
    input logic clk,
    input logic rst,
    // Position of this router in the mesh: straps, constant, inside the mesh
    input coord_t tile_x,
    input coord_t tile_y,
    // Node bypass (static while traffic flows): applied fault configuration; per input port,
    // index = port_e, the port carries a bypassed NI's flits (its neighbour is the failed router)
    input byp_cfg_t fault_cfg = '0,
    input logic [NUM_PORTS-1:0] byp_in = '0,
    // Congestion base (noc_clk, from the register block) and congestion values, index = port_e
    input cong_t cong_base,
    output cong_t [NUM_PORTS-1:0] cong_value,
    // Input links, index = port_e: flits in, credits out
    bsn_link_if.rx in_link[NUM_PORTS],
    // Output links, index = port_e: flits out, credits in
    bsn_link_if.tx out_link[NUM_PORTS],
    // Clock gating (bsn_rtr_pm, on the ungated clock), index = port_e: credit mask of each
    // output port (its receiver asks to sleep), a flit waiting for each output port, and the
    // router's idle condition (combinational from registers and the input links)
    input logic [NUM_PORTS-1:0] out_hold = '0,
    output logic [NUM_PORTS-1:0] out_want,
    output logic [NUM_PORTS-1:0] out_busy,  // a flit in switch traversal or output reg
    output logic idle,
    // Header protection: check enable (RAS_CTRL.HPAR_EN, noc_clk) and, per input port (index =
    // port_e), the header error event of its bsn_hdr_check (one-cycle pulse) and its VC
    input logic hpar_en = 1'b1,
    output logic [NUM_PORTS-1:0] hdr_err,
    output vc_t hdr_err_vc[NUM_PORTS]
);

  localparam int unsigned SideW = FLIT_W / 8;
  localparam int unsigned ProtW = 2 * bsn_ras_pkg::grans(FLIT_W);  // {poison, dpar}
  localparam int unsigned CountW = $clog2(VC_DEPTH + 1);
  localparam logic [NUM_PORTS-1:0] Built = PORTS_BUILT;

  if ((MESH_X < 1) || (MESH_Y < 1) || (MESH_X > 2 ** COORD_W) || (MESH_Y > 2 ** COORD_W))
  begin : g_bad_mesh
    $error("bsn_router: MESH_X and MESH_Y must be 1 to 2**COORD_W");
  end
  if (!PORTS_BUILT[PORT_L]) begin : g_bad_ports
    $error("bsn_router: the local port must be built");
  end
  if ((FLIT_W < ROUTE_HDR_W) || (FLIT_W % 8 != 0)) begin : g_bad_flit_w
    $error("bsn_router: FLIT_W must be a multiple of 8 of at least ROUTE_HDR_W");
  end

  // -------------------------------------------------------------------------------------------
  // Per input VC (index port * NUM_VCS + vc)
  // -------------------------------------------------------------------------------------------
  logic  [   NUM_IVCS-1:0] va_req;
  logic  [   NUM_IVCS-1:0] sa_ready;
  logic  [   NUM_IVCS-1:0] req_tail;
  port_e                   req_port    [NUM_IVCS];
  logic  [    NUM_VCS-1:0] va_cand     [NUM_IVCS];
  logic  [QOS_LEVEL_W-1:0] qos         [NUM_IVCS];
  vc_t                     out_vc      [NUM_IVCS];
  logic  [   NUM_IVCS-1:0] wait_vc;
  logic  [   NUM_IVCS-1:0] escape_only;
  port_e                   route_reg   [NUM_IVCS];
  logic  [    NUM_VCS-1:0] va_prio     [NUM_IVCS];
  logic  [   NUM_IVCS-1:0] va_req_ok;
  logic  [    NUM_VCS-1:0] va_pick     [NUM_IVCS];
  vc_t                     va_pick_vc  [NUM_IVCS];
  logic  [   NUM_IVCS-1:0] va_gnt;
  logic  [  NUM_PORTS-1:0] req_port_oh [NUM_IVCS];
  logic  [  NUM_PORTS-1:0] route_oh    [NUM_IVCS];

  // Port decode and VC number of the VA pick, shared by both allocators and the input units.
  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_ivc
    assign req_port_oh[k] = port_onehot(req_port[k]);
    // The registered port of a VC, which an ACTIVE VC's flits request the switch on (no VA
    // request multiplexer in that path).
    assign route_oh[k]    = port_onehot(route_reg[k]);

    always_comb begin
      va_pick_vc[k] = '0;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (va_pick[k][v]) begin
          va_pick_vc[k] = va_pick_vc[k] | vc_t'(v);
        end
      end
    end
  end

  // Per output port
  logic       [  NUM_VCS-1:0] ovc_free     [NUM_PORTS];
  logic       [  NUM_VCS-1:0] ovc_idle     [NUM_PORTS];
  logic       [   CountW-1:0] adp_crd      [NUM_PORTS];
  logic       [NUM_PORTS-1:0] adp_avail;
  logic       [  NUM_VCS-1:0] ovc_alloc    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] crd_avail    [NUM_PORTS];
  logic       [  NUM_VCS-1:0] crd_in       [NUM_PORTS];
  logic       [NUM_PORTS-1:0] out_gnt      [NUM_PORTS];
  logic       [  NUM_VCS-1:0] out_gnt_ovc  [NUM_PORTS];
  logic       [NUM_PORTS-1:0] out_gnt_tail;
  logic       [NUM_PORTS-1:0] out_idle;

  // Per input port
  logic       [NUM_PORTS-1:0] in_idle;
  logic       [ NUM_IVCS-1:0] vc_open;
  logic       [NUM_PORTS-1:0] in_gnt;
  logic       [  NUM_VCS-1:0] in_gnt_vc    [NUM_PORTS];
  flit_type_e                 st_ftype     [NUM_PORTS];
  vc_t                        st_vc        [NUM_PORTS];
  logic       [   FLIT_W-1:0] st_data      [NUM_PORTS];
  logic       [    SideW-1:0] st_side      [NUM_PORTS];
  logic       [    ProtW-1:0] st_prot      [NUM_PORTS];

  // -------------------------------------------------------------------------------------------
  // Timestamp of the congestion monitors: free running, wrapping, one per router
  // -------------------------------------------------------------------------------------------
  logic       [CONG_TS_W-1:0] ts_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ts_q <= '0;
    end else begin
      ts_q <= ts_q + CONG_TS_W'(1);
    end
  end

  // Adaptive VC of every output port for the route selectors: not allocated (state FREE; the VA
  // free flag's tail-traversal cycle is not counted) and with a credit, from the output units'
  // registers (an absent port is never free).
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_adp
    assign adp_avail[o] = ovc_idle[o][VC_RSP_ADAPTIVE] && (adp_crd[o] != '0);
  end

  // The output units drive the packed cong_value port; the input units take the same values as
  // an unpacked array, element by element (no logic).
  typedef cong_t cong_ports_t[NUM_PORTS];

  function automatic cong_ports_t cong_unpacked(input cong_t [NUM_PORTS-1:0] packed_value);
    cong_ports_t result;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      result[i] = packed_value[i];
    end
    return result;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Input units
  // -------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    if (Built[p]) begin : g_built
      logic  [    NUM_VCS-1:0] u_va_req;
      logic  [    NUM_VCS-1:0] u_sa_ready;
      logic  [    NUM_VCS-1:0] u_req_tail;
      port_e                   u_req_port    [NUM_VCS];
      logic  [    NUM_VCS-1:0] u_va_cand     [NUM_VCS];
      logic  [QOS_LEVEL_W-1:0] u_qos         [NUM_VCS];
      vc_t                     u_out_vc      [NUM_VCS];
      logic  [    NUM_VCS-1:0] u_wait_vc;
      logic  [    NUM_VCS-1:0] u_escape_only;
      port_e                   u_route_reg   [NUM_VCS];
      vc_t                     u_va_gnt_vc   [NUM_VCS];

      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign req_port[p*NUM_VCS+v]  = u_req_port[v];
        assign va_cand[p*NUM_VCS+v]   = u_va_cand[v];
        assign qos[p*NUM_VCS+v]       = u_qos[v];
        assign out_vc[p*NUM_VCS+v]    = u_out_vc[v];
        assign route_reg[p*NUM_VCS+v] = u_route_reg[v];
        assign u_va_gnt_vc[v]         = va_pick_vc[p*NUM_VCS+v];
      end
      assign va_req[p*NUM_VCS+:NUM_VCS]      = u_va_req;
      assign sa_ready[p*NUM_VCS+:NUM_VCS]    = u_sa_ready;
      assign req_tail[p*NUM_VCS+:NUM_VCS]    = u_req_tail;
      assign wait_vc[p*NUM_VCS+:NUM_VCS]     = u_wait_vc;
      assign escape_only[p*NUM_VCS+:NUM_VCS] = u_escape_only;

      bsn_router_input #(
          .MESH_X     (MESH_X),
          .MESH_Y     (MESH_Y),
          .PORTS_BUILT(PORTS_BUILT),
          .FLIT_W     (FLIT_W),
          .VC_DEPTH   (VC_DEPTH),
          .IN_PORT    (port_e'(p))
      ) u_input (
          .clk        (clk),
          .rst        (rst),
          .tile_x     (tile_x),
          .tile_y     (tile_y),
          .hpar_en    (hpar_en),
          .hdr_err    (hdr_err[p]),
          .hdr_err_vc (hdr_err_vc[p]),
          .fault_cfg  (fault_cfg),
          .byp_in     (byp_in[p]),
          .in_link    (in_link[p]),
          .adp_avail  (adp_avail),
          .adp_crd    (adp_crd),
          .cong_value (cong_unpacked(cong_value)),
          .va_req     (u_va_req),
          .sa_ready   (u_sa_ready),
          .req_tail   (u_req_tail),
          .req_port   (u_req_port),
          .va_cand    (u_va_cand),
          .qos        (u_qos),
          .out_vc     (u_out_vc),
          .wait_vc    (u_wait_vc),
          .escape_only(u_escape_only),
          .route_reg  (u_route_reg),
          .va_gnt     (va_gnt[p*NUM_VCS+:NUM_VCS]),
          .va_gnt_vc  (u_va_gnt_vc),
          .sa_gnt     (in_gnt[p]),
          .sa_gnt_vc  (in_gnt_vc[p]),
          .st_ftype   (st_ftype[p]),
          .st_vc      (st_vc[p]),
          .st_data    (st_data[p]),
          .st_side    (st_side[p]),
          .st_prot    (st_prot[p]),
          .port_idle  (in_idle[p]),
          .vc_open    (vc_open[p*NUM_VCS+:NUM_VCS])
      );
    end else begin : g_absent
      assign in_idle[p]                  = 1'b1;
      assign vc_open[p*NUM_VCS+:NUM_VCS] = '0;
      assign hdr_err[p]                  = 1'b0;
      assign hdr_err_vc[p]               = '0;
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
        assign req_port[p*NUM_VCS+v]  = PORT_L;
        assign va_cand[p*NUM_VCS+v]   = '0;
        assign qos[p*NUM_VCS+v]       = '0;
        assign out_vc[p*NUM_VCS+v]    = '0;
        assign route_reg[p*NUM_VCS+v] = PORT_L;
      end
      assign va_req[p*NUM_VCS+:NUM_VCS]      = '0;
      assign sa_ready[p*NUM_VCS+:NUM_VCS]    = '0;
      assign req_tail[p*NUM_VCS+:NUM_VCS]    = '0;
      assign wait_vc[p*NUM_VCS+:NUM_VCS]     = '0;
      assign escape_only[p*NUM_VCS+:NUM_VCS] = '0;
      assign st_ftype[p]                     = FLIT_BODY;
      assign st_vc[p]                        = '0;
      assign st_data[p]                      = '0;
      assign st_side[p]                      = '0;
      assign st_prot[p]                      = '0;
      assign in_link[p].crd_valid            = 1'b0;
      assign in_link[p].crd_vc               = '0;

      // The inputs of a port that is not built are ignored; no grant reaches it.
      logic unused_in;
      assign unused_in = ^{in_link[p].valid, in_link[p].ftype, in_link[p].vc, in_link[p].data,
                           in_link[p].side, in_link[p].dpar, in_link[p].poison, in_gnt[p], in_gnt_vc[p], va_gnt[p*NUM_VCS+:NUM_VCS]};
      logic unused_byp_in;
      assign unused_byp_in = byp_in[p];
    end
  end

  // -------------------------------------------------------------------------------------------
  // VC allocation
  // -------------------------------------------------------------------------------------------
  bsn_vc_prio_mgr u_prio_mgr (
      .clk        (clk),
      .rst        (rst),
      .wait_vc    (wait_vc),
      .route      (route_reg),
      .va_req     (va_req),
      .req_port   (req_port_oh),
      .escape_only(escape_only),
      .prio       (va_prio)
  );

  bsn_vc_alloc u_vc_alloc (
      .clk      (clk),
      .rst      (rst),
      .req      (va_req),
      .req_port (req_port_oh),
      .cand     (va_cand),
      .prio     (va_prio),
      .ovc_free (ovc_free),
      .req_valid(va_req_ok),
      .pick     (va_pick),
      .gnt      (va_gnt),
      .ovc_alloc(ovc_alloc)
  );

  // -------------------------------------------------------------------------------------------
  // Switch allocation
  // -------------------------------------------------------------------------------------------
  // An output port whose receiver asks to sleep offers no stored credit (out_hold, a register of
  // the gating controller); a credit arriving on the link is not masked: the receiver returns
  // none while it requests or sleeps (router document, Clock gating).
  logic [NUM_VCS-1:0] crd_avail_sa[NUM_PORTS];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_crd_mask
    assign crd_avail_sa[o] = crd_avail[o] & ~{NUM_VCS{out_hold[o]}};
  end

  bsn_sw_alloc #(
      .SA_AGE_BOUND(SA_AGE_BOUND)
  ) u_sw_alloc (
      .clk         (clk),
      .rst         (rst),
      .ns_ready    (sa_ready),
      .req_tail    (req_tail),
      .out_vc      (out_vc),
      .sp_req      (va_req_ok),
      .va_pick     (va_pick),
      .va_gnt      (va_gnt),
      .req_port    (req_port_oh),
      .ns_port     (route_oh),
      .qos         (qos),
      .crd_avail   (crd_avail_sa),
      .crd_in      (crd_in),
      .in_gnt      (in_gnt),
      .in_gnt_vc   (in_gnt_vc),
      .out_gnt     (out_gnt),
      .out_gnt_ovc (out_gnt_ovc),
      .out_gnt_tail(out_gnt_tail)
  );

  // -------------------------------------------------------------------------------------------
  // Output units
  // -------------------------------------------------------------------------------------------
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    if (Built[o]) begin : g_built
      logic [NUM_VCS-1:0] crd_take;
      logic [NUM_VCS-1:0] crd_ret;
      logic [ CountW-1:0] crd_count[NUM_VCS];

      bsn_router_output #(
          .FLIT_W  (FLIT_W),
          .VC_DEPTH(VC_DEPTH)
      ) u_output (
          .clk        (clk),
          .rst        (rst),
          .out_link   (out_link[o]),
          .ts         (ts_q),
          .cong_base  (cong_base),
          .cong_value (cong_value[o]),
          .va_alloc   (ovc_alloc[o]),
          .ovc_free   (ovc_free[o]),
          .ovc_idle   (ovc_idle[o]),
          .sa_gnt     (out_gnt[o]),
          .sa_gnt_ovc (out_gnt_ovc[o]),
          .sa_gnt_tail(out_gnt_tail[o]),
          .crd_avail  (crd_avail[o]),
          .crd_take   (crd_take),
          .crd_ret    (crd_ret),
          .crd_count  (crd_count),
          .st_ftype   (st_ftype),
          .st_vc      (st_vc),
          .st_data    (st_data),
          .st_side    (st_side),
          .st_prot    (st_prot),
          .busy       (out_busy[o])
      );

      assign adp_crd[o] = crd_count[VC_RSP_ADAPTIVE];
      assign crd_in[o]  = crd_ret;

      // Idle: output register empty, every credit of every VC back.
      always_comb begin
        out_idle[o] = !out_link[o].valid;
        for (int unsigned w = 0; w < NUM_VCS; w++) begin
          if (crd_count[w] != CountW'(VC_DEPTH)) out_idle[o] = 1'b0;
        end
      end

      // The credit takes are used inside the output unit.
      logic unused_crd;
      assign unused_crd = ^crd_take;
    end else begin : g_absent
      assign out_idle[o]        = 1'b1;
      assign out_busy[o]        = 1'b0;
      assign ovc_free[o]        = '0;
      assign ovc_idle[o]        = '0;
      assign crd_avail[o]       = '0;
      assign crd_in[o]          = '0;
      assign adp_crd[o]         = '0;
      assign cong_value[o]      = '0;
      assign out_link[o].valid  = 1'b0;
      assign out_link[o].ftype  = FLIT_BODY;
      assign out_link[o].vc     = '0;
      assign out_link[o].data   = '0;
      assign out_link[o].side   = '0;
      assign out_link[o].dpar   = '0;
      assign out_link[o].poison = '0;

      // The credit inputs of a port that is not built are ignored; no grant reaches it.
      logic unused_out;
      assign unused_out = ^{out_link[o].crd_valid, out_link[o].crd_vc, ovc_alloc[o], out_gnt[o],
                            out_gnt_ovc[o], out_gnt_tail[o], out_hold[o]};
    end
  end

  // -------------------------------------------------------------------------------------------
  // Clock-gating status
  // -------------------------------------------------------------------------------------------
  // A flit waits for output port o: a VC with a packet at its front (not IDLE) whose registered
  // selected port is o. Taken from registers, off the allocation paths. A queued head in its
  // ROUTING cycle still shows the port of the packet before it, one cycle; a VC that is ACTIVE
  // between flits shows its port though it has none to send, but then the receiver holds that
  // packet's VC open and is not idle, so no sleeper is woken for nothing.
  always_comb begin
    out_want = '0;
    for (int unsigned k = 0; k < NUM_IVCS; k++) begin
      if (vc_open[k]) out_want = out_want | route_oh[k];
    end
  end

  assign idle = (&in_idle) && (&out_idle);

endmodule
