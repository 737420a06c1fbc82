// bsn_mesh: MESH_X x MESH_Y mesh of bsn_router with registered links between neighbours.
// Function: router (x, y) serves node y * MESH_X + x. Every link between two neighbouring
// routers has one bsn_link_reg per direction (flit forward one register, credit backward one
// register). The local port of router n connects to local_in[n] and local_out[n] through the
// tile's node-bypass multiplexer (bsn_tile_bypass, at the port of the tile's bypass neighbour
// BYP_DIR[n] that faces router n); the NI's own registers are the link stage there. With
// fault_map[n] set the NI is joined to that port instead, router n's links are idle and its
// clock gate is off. Ports at the mesh edge are not built; their inputs are tied to zero.
// Routers get their coordinates as straps, so routers with the same ports are one module.
// Clock gating: each router runs on the gated clock of its bsn_clk_gate with enable
// rtr_clk_en[n] && !fault_map[n] (bsn_rtr_pm on the ungated clk); every link carries a
// bsn_pm_if (pm_link, index = receiving node * NUM_PORTS + port) between the receiving
// router's controller and the transmitter (a neighbour's controller, or an NI through
// local_sleep_req / local_sleep_ack / local_wake, which follow the NI's link). Link registers
// stay on clk. fault_map and fault_cfg change only while the fabric is drained. A failed
// router's controller is held out of sleep; in the cycle a map bit changes (fault_map against
// its registered copy) the controllers of that tile's router and of its bypass neighbour, whose
// handshake partners change, withdraw their requests and take no acknowledgement or wake.
// Latency: zero-load head flit from local_in[s] to local_out[d] over H router-to-router links:
// 4 * H + 3 cycles (gating off, or every router awake); a sleeping router costs 3 cycles.
// Handshakes: credit-based on every link, as bsn_link_if states.
// Congestion: one cong_base for every router; cong_value[node][port] per router and port.
module bsn_mesh
  import bsn_pkg::*;
  import bsn_byp_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned MESH_X       = 4,
    parameter int unsigned MESH_Y       = 4,
    parameter int unsigned FLIT_W       = 128,
    parameter int unsigned VC_DEPTH     = 4,
    parameter int unsigned SA_AGE_BOUND = 16,
    // Bypass-neighbour direction of every tile, index = node id (the node table's column)
    parameter byp_table_t  BYP_DIR      = circle_byp_table(MESH_X, MESH_Y)
) (
    // Clock and synchronous reset
    input  logic                                             clk,
    input  logic                                             rst,
    // Congestion base (noc_clk, register block) and congestion values, index [node][port]
    input  cong_t                                            cong_base,
    // Node bypass (noc_clk, one register of the register block): applied fault map, index =
    // node id, and the fault configuration derived from it
    input  logic          [MESH_X*MESH_Y-1:0]                fault_map = '0,
    input  byp_cfg_t                                         fault_cfg = '0,
    output cong_t         [MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] cong_value,
    // Local ports, index = node id: flits from each NI, credits back to it
           bsn_link_if.rx                                    local_in            [MESH_X*MESH_Y],
    // Local ports, index = node id: flits to each NI, credits from it
           bsn_link_if.tx                                    local_out           [MESH_X*MESH_Y],
    // Clock gating settings (noc_clk): idle time (0: gating off), gated-cycle counter clear
    input  logic          [             15:0]                idle_time = '0,
    input  logic                                             cnt_clear = 1'b0,
    // Sleep handshake of each local input link, index = node id (the NI is the transmitter)
    output logic          [MESH_X*MESH_Y-1:0]                local_sleep_req,
    input  logic          [MESH_X*MESH_Y-1:0]                local_sleep_ack = '0,
    input  logic          [MESH_X*MESH_Y-1:0]                local_wake = '0,
    // Per router: in SLEEP, idle (registered), gated-cycle counter; some counter saturated
    output logic          [MESH_X*MESH_Y-1:0]                rtr_asleep,
    output logic          [MESH_X*MESH_Y-1:0]                rtr_idle,
    output logic          [MESH_X*MESH_Y-1:0][         31:0] gated_cnt,
    output logic                                             gated_sat,
    // Header protection: check enable to every router; header error events (one-cycle pulses)
    // and their VCs, index [node][input port]
    input  logic                                             hpar_en = 1'b1,
    output logic          [MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] hdr_err,
    output vc_t           [MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] hdr_err_vc
);

  localparam int unsigned NumNodes = MESH_X * MESH_Y;
  localparam int unsigned NumLinks = NumNodes * NUM_PORTS;
  localparam int unsigned PortL = int'(PORT_L);
  localparam int unsigned PortN = int'(PORT_N);
  localparam int unsigned PortE = int'(PORT_E);
  localparam int unsigned PortS = int'(PORT_S);
  localparam int unsigned PortW = int'(PORT_W);

  if ((MESH_X < 2) || (MESH_Y < 2)) begin : g_bad_mesh
    $error("bsn_mesh: MESH_X and MESH_Y must be at least 2 (every tile has a bypass neighbour)");
  end
  if (byp_table_errors(MESH_X, MESH_Y, BYP_DIR) != 0) begin : g_bad_byp
    $error("bsn_mesh: BYP_DIR must name an existing neighbour per tile, each router at most once");
  end

  // Flit and credit valid at every router input and output, index = node * NUM_PORTS + port:
  // no further use in the design; the node-bypass bound checker reads them (nothing reaches a
  // failed router).
  logic [NumLinks-1:0] rtr_in_valid;
  logic [NumLinks-1:0] rtr_in_crd;
  logic [NumLinks-1:0] rtr_out_valid;
  logic [NumLinks-1:0] rtr_out_crd;
  logic                unused_rtr_link;
  assign unused_rtr_link = ^{rtr_in_valid, rtr_in_crd, rtr_out_valid, rtr_out_crd};

  // Local port of every router at mesh level, index = node id: the tile bypass of the tile
  // (instantiated at its bypass neighbour's port) drives rt_lin and reads rt_lout.
  bsn_link_if #(.FLIT_W(FLIT_W)) rt_lin[NumNodes] ();
  bsn_link_if #(.FLIT_W(FLIT_W)) rt_lout[NumNodes] ();

  // Router output links at mesh level, index = node * NUM_PORTS + port, so that a link register
  // of one node can reach the output of its neighbour.
  bsn_link_if #(.FLIT_W(FLIT_W)) rt_out[NumLinks] ();

  // Sleep handshake of every link, index = receiving node * NUM_PORTS + port; and the outputs of
  // each controller's transmitter side, index = transmitting node * NUM_PORTS + port.
  bsn_pm_if pm_link[NumLinks] ();
  logic [NumLinks-1:0] tx_sleep_ack;
  logic [NumLinks-1:0] tx_wake;
  logic [NumLinks-1:0] tx_sleep_req;

  // Clock enable of every router's gating controller (the fault map is ANDed in at the gate).
  logic [NumNodes-1:0] rtr_clk_en;
  logic [NumNodes-1:0] rtr_sat;

  assign gated_sat = |rtr_sat;

  // Map bits that change in this cycle: the applied map against its copy of the last cycle.
  logic [NumNodes-1:0] fault_map_q;
  logic [NumNodes-1:0] map_chg;

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_map_q <= '0;
    end else begin
      fault_map_q <= fault_map;
    end
  end

  assign map_chg = fault_map ^ fault_map_q;

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    localparam int unsigned NodeX = n % MESH_X;
    localparam int unsigned NodeY = n / MESH_X;
    // Neighbour node and the port it uses toward this node, per direction.
    localparam int unsigned NodeN = n + MESH_X;
    localparam int unsigned NodeE = n + 1;
    localparam int unsigned NodeS = n - MESH_X;
    localparam int unsigned NodeW = n - 1;

    bsn_link_if #(.FLIT_W(FLIT_W)) rin[NUM_PORTS] ();
    bsn_link_if #(.FLIT_W(FLIT_W)) rout[NUM_PORTS] ();

    localparam logic [NUM_PORTS-1:0] Built = ports_built(MESH_X, MESH_Y, NodeX, NodeY);

    logic                 gclk;
    logic                 pm_idle;
    logic                 idle;
    logic [NUM_PORTS-1:0] out_hold;
    logic [NUM_PORTS-1:0] out_want;
    logic [NUM_PORTS-1:0] out_valid;
    logic [NUM_PORTS-1:0] in_sleep_req;
    logic [NUM_PORTS-1:0] in_sleep_ack;
    logic [NUM_PORTS-1:0] in_wake;
    logic [NUM_PORTS-1:0] out_sleep_ack;
    logic [NUM_PORTS-1:0] out_wake;
    vc_t                  rtr_err_vc    [NUM_PORTS];

    // Handshake restart: the map bit of this tile, or of the tile this router serves as bypass
    // neighbour, changes in this cycle. Both routers' links to NI n (and B's bypass port) get
    // another transmitter in this cycle, whose acknowledgement and wake answer the old receiver:
    // they are not taken, and the request is withdrawn (hold_run), so every transmitter of
    // these links sees sleep_req low now and answers the new pairing from the next cycle.
    logic [NUM_PORTS-1:0] served_chg;
    logic                 pm_restart;
    assign served_chg[PORT_L] = 1'b0;
    assign pm_restart         = map_chg[n] || (|served_chg);

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pm_port
      assign pm_link[n*NUM_PORTS+p].sleep_req = in_sleep_req[p];
      assign in_sleep_ack[p]                  = pm_link[n*NUM_PORTS+p].sleep_ack && !pm_restart;
      assign in_wake[p]                       = pm_link[n*NUM_PORTS+p].wake && !pm_restart;
      assign tx_sleep_ack[n*NUM_PORTS+p]      = out_sleep_ack[p];
      assign tx_wake[n*NUM_PORTS+p]           = out_wake[p];
    end

    bsn_rtr_pm #(
        .PORTS_BUILT(Built),
        .IDLE_W     (16),
        .CNT_W      (32)
    ) u_rtr_pm (
        .clk          (clk),
        .rst          (rst),
        .idle_time    (idle_time),
        .cnt_clear    (cnt_clear),
        .hold_run     (fault_map[n] || pm_restart),
        .rtr_idle     (idle),
        .out_valid    (out_valid),
        .out_want     (out_want),
        .out_hold     (out_hold),
        .in_sleep_req (in_sleep_req),
        .in_sleep_ack (in_sleep_ack),
        .in_wake      (in_wake),
        .out_sleep_req(tx_sleep_req[n*NUM_PORTS+:NUM_PORTS]),
        .out_sleep_ack(out_sleep_ack),
        .out_wake     (out_wake),
        .clk_en       (rtr_clk_en[n]),
        .asleep       (rtr_asleep[n]),
        .idle_q       (pm_idle),
        .gated_cnt    (gated_cnt[n]),
        .gated_sat    (rtr_sat[n])
    );

    // The clock of a failed router stops: one enable from the gating controller and the map.
    bsn_clk_gate u_rtr_cg (
        .clk    (clk),
        .en     (rtr_clk_en[n] && !fault_map[n]),
        .test_en(1'b0),
        .gclk   (gclk)
    );

    // A failed router holds nothing (it was drained when the map was applied): idle.
    assign rtr_idle[n] = pm_idle || fault_map[n];

    // Local input link: the NI is the transmitter. The NI never sleeps, so the transmitter
    // side of the local output port sees no request. While the tile is bypassed the NI's
    // handshake is with its bypass neighbour's controller (bypass port), and this router's
    // local port sees an NI that acknowledges every sleep request at once and never wakes it.
    localparam int unsigned BypNode = (BYP_DIR[n] == PORT_N) ? NodeN :
                                      (BYP_DIR[n] == PORT_E) ? NodeE :
                                      (BYP_DIR[n] == PORT_S) ? NodeS : NodeW;
    localparam int unsigned BypPort = int'(port_opposite(BYP_DIR[n]));

    assign local_sleep_req[n] = fault_map[n] ? pm_link[BypNode*NUM_PORTS+BypPort].sleep_req :
        pm_link[n*NUM_PORTS+PortL].sleep_req;
    assign pm_link[n*NUM_PORTS+PortL].sleep_ack = fault_map[n] ?
        pm_link[n*NUM_PORTS+PortL].sleep_req : local_sleep_ack[n];
    assign pm_link[n*NUM_PORTS+PortL].wake = local_wake[n] && !fault_map[n];
    assign tx_sleep_req[n*NUM_PORTS+PortL] = 1'b0;

    // Input ports that carry a bypassed NI: the neighbour behind the port is failed and names
    // this router as its bypass neighbour.
    logic [NUM_PORTS-1:0] byp_in;
    assign byp_in[PORT_L] = 1'b0;

    bsn_router #(
        .MESH_X      (MESH_X),
        .MESH_Y      (MESH_Y),
        .PORTS_BUILT (ports_built(MESH_X, MESH_Y, NodeX, NodeY)),
        .FLIT_W      (FLIT_W),
        .VC_DEPTH    (VC_DEPTH),
        .SA_AGE_BOUND(SA_AGE_BOUND)
    ) u_router (
        .clk       (gclk),
        .rst       (rst),
        .tile_x    (coord_t'(NodeX)),
        .tile_y    (coord_t'(NodeY)),
        .fault_cfg (fault_cfg),
        .byp_in    (byp_in),
        .cong_base (cong_base),
        .cong_value(cong_value[n]),
        .in_link   (rin),
        .out_link  (rout),
        .out_hold  (out_hold),
        .out_want  (out_want),
        .out_busy  (out_valid),
        .idle      (idle),
        .hpar_en   (hpar_en),
        .hdr_err   (hdr_err[n]),
        .hdr_err_vc(rtr_err_vc)
    );

    // Header error VCs, unpacked at the router, packed at mesh level (no logic).
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_err_vc
      assign hdr_err_vc[n][p] = rtr_err_vc[p];
    end

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mon
      assign rtr_in_valid[n*NUM_PORTS+p]  = rin[p].valid;
      assign rtr_in_crd[n*NUM_PORTS+p]    = rout[p].crd_valid;
      assign rtr_out_valid[n*NUM_PORTS+p] = rout[p].valid;
      assign rtr_out_crd[n*NUM_PORTS+p]   = rin[p].crd_valid;
    end

    // Local port: to the mesh-level local links, which the tile bypass joins to the NI.
    assign rin[PORT_L].valid                = rt_lin[n].valid;
    assign rin[PORT_L].ftype                = rt_lin[n].ftype;
    assign rin[PORT_L].vc                   = rt_lin[n].vc;
    assign rin[PORT_L].data                 = rt_lin[n].data;
    assign rin[PORT_L].side                 = rt_lin[n].side;
    assign rin[PORT_L].dpar                 = rt_lin[n].dpar;
    assign rin[PORT_L].poison               = rt_lin[n].poison;
    assign rt_lin[n].crd_valid              = rin[PORT_L].crd_valid;
    assign rt_lin[n].crd_vc                 = rin[PORT_L].crd_vc;

    assign rt_lout[n].valid                 = rout[PORT_L].valid;
    assign rt_lout[n].ftype                 = rout[PORT_L].ftype;
    assign rt_lout[n].vc                    = rout[PORT_L].vc;
    assign rt_lout[n].data                  = rout[PORT_L].data;
    assign rt_lout[n].side                  = rout[PORT_L].side;
    assign rt_lout[n].dpar                  = rout[PORT_L].dpar;
    assign rt_lout[n].poison                = rout[PORT_L].poison;
    assign rout[PORT_L].crd_valid           = rt_lout[n].crd_valid;
    assign rout[PORT_L].crd_vc              = rt_lout[n].crd_vc;

    assign rt_out[n*NUM_PORTS+PortL].valid  = 1'b0;
    assign rt_out[n*NUM_PORTS+PortL].ftype  = FLIT_BODY;
    assign rt_out[n*NUM_PORTS+PortL].vc     = '0;
    assign rt_out[n*NUM_PORTS+PortL].data   = '0;
    assign rt_out[n*NUM_PORTS+PortL].side   = '0;
    assign rt_out[n*NUM_PORTS+PortL].dpar   = '0;
    assign rt_out[n*NUM_PORTS+PortL].poison = '0;

    // Mesh ports: the router outputs go to the mesh-level array; each input comes through the
    // link register from the neighbour's output that faces this node.
    for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port
      localparam bit Present = ((p == PortN) && (NodeY + 1 < MESH_Y)) ||
                               ((p == PortE) && (NodeX + 1 < MESH_X)) ||
                               ((p == PortS) && (NodeY > 0)) ||
                               ((p == PortW) && (NodeX > 0));
      localparam int unsigned Peer = (p == PortN) ? NodeN : (p == PortE) ? NodeE :
                                     (p == PortS) ? NodeS : NodeW;
      localparam int unsigned PeerPort = (p == PortN) ? PortS : (p == PortE) ? PortW :
                                         (p == PortS) ? PortN : PortE;

      // This port is the bypass port of the tile behind it (that tile names this router).
      localparam bit BypPortOf = Present && (BYP_DIR[Peer] == port_e'(PeerPort));
      // This port faces this tile's own bypass neighbour.
      localparam bit ToBypNode = Present && (BYP_DIR[n] == port_e'(p));

      if (BypPortOf) begin : g_byp_in
        assign byp_in[p]     = fault_map[Peer];
        assign served_chg[p] = map_chg[Peer];
      end else begin : g_no_byp_in
        assign byp_in[p]     = 1'b0;
        assign served_chg[p] = 1'b0;
      end

      if (BypPortOf) begin : g_tile_byp
        // Link from the neighbour through its link register, then the tile bypass of the
        // neighbour's tile; this port's output also passes the tile bypass.
        bsn_link_if #(.FLIT_W(FLIT_W)) lk ();

        bsn_link_reg u_link_reg (
            .clk (clk),
            .rst (rst),
            .up  (rt_out[Peer*NUM_PORTS+PeerPort]),
            .down(lk)
        );

        bsn_tile_bypass u_tile_byp (
            .byp    (fault_map[Peer]),
            .ni_in  (local_in[Peer]),
            .ni_out (local_out[Peer]),
            .rtr_in (rt_lin[Peer]),
            .rtr_out(rt_lout[Peer]),
            .lk_in  (lk),
            .nb_in  (rin[p]),
            .nb_out (rout[p]),
            .lk_out (rt_out[n*NUM_PORTS+p])
        );
      end else begin : g_plain_out
        assign rt_out[n*NUM_PORTS+p].valid  = rout[p].valid;
        assign rt_out[n*NUM_PORTS+p].ftype  = rout[p].ftype;
        assign rt_out[n*NUM_PORTS+p].vc     = rout[p].vc;
        assign rt_out[n*NUM_PORTS+p].data   = rout[p].data;
        assign rt_out[n*NUM_PORTS+p].side   = rout[p].side;
        assign rt_out[n*NUM_PORTS+p].dpar   = rout[p].dpar;
        assign rt_out[n*NUM_PORTS+p].poison = rout[p].poison;
        assign rout[p].crd_valid            = rt_out[n*NUM_PORTS+p].crd_valid;
        assign rout[p].crd_vc               = rt_out[n*NUM_PORTS+p].crd_vc;
      end

      if (Present) begin : g_link
        if (!BypPortOf) begin : g_reg
          bsn_link_reg u_link_reg (
              .clk (clk),
              .rst (rst),
              .up  (rt_out[Peer*NUM_PORTS+PeerPort]),
              .down(rin[p])
          );
        end

        // Sleep handshake: this router receives, the neighbour's port toward it transmits (the
        // bypassed NI on a bypass port).
        if (BypPortOf) begin : g_pm_byp
          assign pm_link[n*NUM_PORTS+p].sleep_ack = fault_map[Peer] ? local_sleep_ack[Peer] :
              tx_sleep_ack[Peer*NUM_PORTS+PeerPort];
          assign pm_link[n*NUM_PORTS+p].wake = fault_map[Peer] ? local_wake[Peer] :
              tx_wake[Peer*NUM_PORTS+PeerPort];
        end else begin : g_pm
          assign pm_link[n*NUM_PORTS+p].sleep_ack = tx_sleep_ack[Peer*NUM_PORTS+PeerPort];
          assign pm_link[n*NUM_PORTS+p].wake      = tx_wake[Peer*NUM_PORTS+PeerPort];
        end
        // The neighbour's port toward this router transmits to this router's input, or, on the
        // port toward this tile's bypass neighbour while bypassed, to the NI, which never sleeps.
        if (ToBypNode) begin : g_tx_byp
          assign tx_sleep_req[Peer*NUM_PORTS+PeerPort] = pm_link[n*NUM_PORTS+p].sleep_req &&
              !fault_map[n];
        end else begin : g_tx
          assign tx_sleep_req[Peer*NUM_PORTS+PeerPort] = pm_link[n*NUM_PORTS+p].sleep_req;
        end
      end else begin : g_edge
        // No transmitter: the controller ignores the handshake of a port that is not built.
        assign pm_link[n*NUM_PORTS+p].sleep_ack = 1'b0;
        assign pm_link[n*NUM_PORTS+p].wake      = 1'b0;
        assign tx_sleep_req[n*NUM_PORTS+p]      = 1'b0;

        // Edge port: inputs tied to zero, the router ignores them and drives zero outputs.
        assign rin[p].valid                     = 1'b0;
        assign rin[p].ftype                     = FLIT_BODY;
        assign rin[p].vc                        = '0;
        assign rin[p].data                      = '0;
        assign rin[p].side                      = '0;
        assign rin[p].dpar                      = '0;
        assign rin[p].poison                    = '0;
        assign rt_out[n*NUM_PORTS+p].crd_valid  = 1'b0;
        assign rt_out[n*NUM_PORTS+p].crd_vc     = '0;

        logic unused_edge;
        assign unused_edge = ^{rin[p].crd_valid, rin[p].crd_vc};
      end
    end

    // The local slot of the mesh-level array carries no link.
    assign rt_out[n*NUM_PORTS+PortL].crd_valid = 1'b0;
    assign rt_out[n*NUM_PORTS+PortL].crd_vc    = '0;
  end

endmodule
