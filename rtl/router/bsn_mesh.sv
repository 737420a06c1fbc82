// bsn_mesh: MESH_X x MESH_Y mesh of bsn_router with registered links between neighbours.
// Function: router (x, y) serves node y * MESH_X + x. Every link between two neighbouring
// routers has one bsn_link_reg per direction (flit forward one register, credit backward one
// register): E of (x, y) to W of (x+1, y) and N of (x, y) to S of (x, y+1), and back. The local
// port of router n connects directly to local_in[n] and local_out[n]; the NI's own registers are
// the link stage there. Ports at the mesh edge are not built; the mesh ties their inputs to zero.
// Each router gets its coordinates as constant straps and its built ports as its only parameter
// that depends on the position, so routers with the same ports are one module.
// Clock gating: each router runs on the gated clock of its bsn_clk_gate (u_rtr_cg) with enable
// rtr_clk_en[n] from its controller bsn_rtr_pm (u_rtr_pm, ungated clk); every link carries a
// bsn_pm_if (pm_link, index = receiving node * NUM_PORTS + port) between the receiving
// router's controller and the transmitter (the neighbour's controller, or the NI through
// local_sleep_req / local_sleep_ack / local_wake). Link registers stay on clk.
// Latency: zero-load head flit from local_in[s] to local_out[d] over H router-to-router links:
// 4 * H + 3 cycles (gating off, or every router awake); a sleeping router costs 3 cycles.
// Handshakes: credit-based on every link, as bsn_link_if states.
// Congestion: one cong_base for every router; cong_value[node][port] gathers each router's
// registered per-port congestion values (zero for a port that is not built).
module bsn_mesh
  import bsn_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned MESH_X       = 4,
    parameter int unsigned MESH_Y       = 4,
    parameter int unsigned FLIT_W       = 128,
    parameter int unsigned VC_DEPTH     = 4,
    parameter int unsigned SA_AGE_BOUND = 16
) (
    // Clock and synchronous reset
    input  logic                                             clk,
    input  logic                                             rst,
    // Congestion base (noc_clk, register block) and congestion values, index [node][port]
    input  cong_t                                            cong_base,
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

  if ((MESH_X < 1) || (MESH_Y < 1)) begin : g_bad_mesh
    $error("bsn_mesh: MESH_X and MESH_Y must be at least 1");
  end

  // Router output links at mesh level, index = node * NUM_PORTS + port, so that a link register
  // of one node can reach the output of its neighbour.
  bsn_link_if #(.FLIT_W(FLIT_W)) rt_out[NumLinks] ();

  // Sleep handshake of every link, index = receiving node * NUM_PORTS + port; and the outputs of
  // each controller's transmitter side, index = transmitting node * NUM_PORTS + port.
  bsn_pm_if pm_link[NumLinks] ();
  logic [NumLinks-1:0] tx_sleep_ack;
  logic [NumLinks-1:0] tx_wake;
  logic [NumLinks-1:0] tx_sleep_req;

  // Clock enable of every router's clock gate (node bypass adds its fault-map term here).
  logic [NumNodes-1:0] rtr_clk_en;
  logic [NumNodes-1:0] rtr_sat;

  assign gated_sat = |rtr_sat;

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

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pm_port
      assign pm_link[n*NUM_PORTS+p].sleep_req = in_sleep_req[p];
      assign in_sleep_ack[p]                  = pm_link[n*NUM_PORTS+p].sleep_ack;
      assign in_wake[p]                       = pm_link[n*NUM_PORTS+p].wake;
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
        .idle_q       (rtr_idle[n]),
        .gated_cnt    (gated_cnt[n]),
        .gated_sat    (rtr_sat[n])
    );

    bsn_clk_gate u_rtr_cg (
        .clk    (clk),
        .en     (rtr_clk_en[n]),
        .test_en(1'b0),
        .gclk   (gclk)
    );

    // Local input link: the NI is the transmitter. The NI never sleeps, so the transmitter
    // side of the local output port sees no request.
    assign local_sleep_req[n]                   = pm_link[n*NUM_PORTS+PortL].sleep_req;
    assign pm_link[n*NUM_PORTS+PortL].sleep_ack = local_sleep_ack[n];
    assign pm_link[n*NUM_PORTS+PortL].wake      = local_wake[n];
    assign tx_sleep_req[n*NUM_PORTS+PortL]      = 1'b0;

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

    // Local port: direct connection to the NI.
    assign rin[PORT_L].valid                = local_in[n].valid;
    assign rin[PORT_L].ftype                = local_in[n].ftype;
    assign rin[PORT_L].vc                   = local_in[n].vc;
    assign rin[PORT_L].data                 = local_in[n].data;
    assign rin[PORT_L].side                 = local_in[n].side;
    assign rin[PORT_L].dpar                 = local_in[n].dpar;
    assign rin[PORT_L].poison               = local_in[n].poison;
    assign local_in[n].crd_valid            = rin[PORT_L].crd_valid;
    assign local_in[n].crd_vc               = rin[PORT_L].crd_vc;

    assign local_out[n].valid               = rout[PORT_L].valid;
    assign local_out[n].ftype               = rout[PORT_L].ftype;
    assign local_out[n].vc                  = rout[PORT_L].vc;
    assign local_out[n].data                = rout[PORT_L].data;
    assign local_out[n].side                = rout[PORT_L].side;
    assign local_out[n].dpar                = rout[PORT_L].dpar;
    assign local_out[n].poison              = rout[PORT_L].poison;
    assign rout[PORT_L].crd_valid           = local_out[n].crd_valid;
    assign rout[PORT_L].crd_vc              = local_out[n].crd_vc;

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

      assign rt_out[n*NUM_PORTS+p].valid  = rout[p].valid;
      assign rt_out[n*NUM_PORTS+p].ftype  = rout[p].ftype;
      assign rt_out[n*NUM_PORTS+p].vc     = rout[p].vc;
      assign rt_out[n*NUM_PORTS+p].data   = rout[p].data;
      assign rt_out[n*NUM_PORTS+p].side   = rout[p].side;
      assign rt_out[n*NUM_PORTS+p].dpar   = rout[p].dpar;
      assign rt_out[n*NUM_PORTS+p].poison = rout[p].poison;
      assign rout[p].crd_valid            = rt_out[n*NUM_PORTS+p].crd_valid;
      assign rout[p].crd_vc               = rt_out[n*NUM_PORTS+p].crd_vc;

      if (Present) begin : g_link
        bsn_link_reg u_link_reg (
            .clk (clk),
            .rst (rst),
            .up  (rt_out[Peer*NUM_PORTS+PeerPort]),
            .down(rin[p])
        );

        // Sleep handshake: this router receives, the neighbour's port toward it transmits.
        assign pm_link[n*NUM_PORTS+p].sleep_ack      = tx_sleep_ack[Peer*NUM_PORTS+PeerPort];
        assign pm_link[n*NUM_PORTS+p].wake           = tx_wake[Peer*NUM_PORTS+PeerPort];
        assign tx_sleep_req[Peer*NUM_PORTS+PeerPort] = pm_link[n*NUM_PORTS+p].sleep_req;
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
