// bsn_vc_prio_mgr: centralized priority manager of the VC allocator's first stage.
// Function: after "High Performance and Energy Efficiency in Network on Chip Design" (Yan, 2018),
// Chapter 3, section "CPMA in Virtual Allocation", Algorithm 1. Input VCs that wait for VA and
// request the same output port in the same virtual network are ranked in index order
// (port * NUM_VCS + vc); the input VC of rank r gets priority on output VC
// vnet * VCS_PER_VNET + ((r + rot) mod VCS_PER_VNET), so that competing input VCs ask for
// different output VCs. rot advances every cycle, which rotates the assignment for fairness.
// Escape reservation: in the cycle in which a head that may take only the escape VC requests a
// port, every other response head requesting that port gets priority on the adaptive VC, so that
// the escape head and an adaptive head that arrive together take different VCs.
// Latency: the ranked vectors take one cycle: their inputs are registered state (WAIT_VC and
// route registers of the input units) and they are registered, so they are ready at the start
// of the allocation cycle. The escape reservation is a short decode of the current requests
// ahead of the first-stage arbiters.
// Handshakes: none. Every prio entry is one-hot within its own virtual network's VCs.
module bsn_vc_prio_mgr
  import bsn_pkg::*;
  import bsn_router_pkg::*;
(
    // Clock and synchronous reset
    input  logic                  clk,
    input  logic                  rst,
    // Registered state of the input VCs (index port * NUM_VCS + vc)
    input  logic  [ NUM_IVCS-1:0] wait_vc,                // input VC waits for VA
    input  port_e                 route      [NUM_IVCS],  // its requested output port
    // Current VA requests, for the escape reservation
    input  logic  [ NUM_IVCS-1:0] va_req,                 // head requests VA this cycle
    input  logic  [NUM_PORTS-1:0] req_port   [NUM_IVCS],  // its selected port (one-hot)
    input  logic  [ NUM_IVCS-1:0] escape_only,            // it may take the escape VC only
    // First-stage priority vector of every input VC (one-hot)
    output logic  [  NUM_VCS-1:0] prio       [NUM_IVCS]
);

  localparam int unsigned RankW = (VCS_PER_VNET > 1) ? $clog2(VCS_PER_VNET) : 1;

  if ((VCS_PER_VNET < 2) || ((VCS_PER_VNET & (VCS_PER_VNET - 1)) != 0)) begin : g_bad_vcs
    $error("bsn_vc_prio_mgr: VCS_PER_VNET must be a power of two of at least 2");
  end

  // Rotation: advances every cycle, wraps at VCS_PER_VNET (a power of two).
  logic [RankW-1:0] rot_q;
  always_ff @(posedge clk) begin
    if (rst) begin
      rot_q <= '0;
    end else begin
      rot_q <= rot_q + RankW'(1);
    end
  end

  // Input VCs waiting for each output port.
  logic [NUM_PORTS-1:0] route_oh[ NUM_IVCS];
  logic [ NUM_IVCS-1:0] wait_at [NUM_PORTS];

  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_wait
    assign route_oh[k] = port_onehot(route[k]);
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign wait_at[p][k] = wait_vc[k] && route_oh[k][p];
    end
  end

  // Ports requested in this cycle by a head that may take the escape VC only.
  logic [NUM_PORTS-1:0] esc_at_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_esc
    logic [NUM_IVCS-1:0] hits;
    for (genvar k = 0; k < NUM_IVCS; k++) begin : g_k
      assign hits[k] = va_req[k] && escape_only[k] && req_port[k][p];
    end
    assign esc_at_port[p] = |hits;
  end

  // Per output port, the number (modulo VCS_PER_VNET) of earlier input VCs of the same virtual
  // network waiting for it: one running count per port and virtual network, in index order.
  logic [RankW-1:0] rank_at[NUM_PORTS][NUM_IVCS];

  always_comb begin
    logic [RankW-1:0] run[NUM_PORTS][NUM_VNETS];
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned n = 0; n < NUM_VNETS; n++) begin
        run[p][n] = '0;
      end
    end
    for (int unsigned k = 0; k < NUM_IVCS; k++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        rank_at[p][k] = run[p][(k%NUM_VCS)/VCS_PER_VNET];
        run[p][(k%NUM_VCS)/VCS_PER_VNET] = run[p][(k%NUM_VCS)/VCS_PER_VNET] + RankW'(wait_at[p][k]);
      end
    end
  end

  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_ivc
    localparam int unsigned Vnet = (k % NUM_VCS) / VCS_PER_VNET;
    localparam int unsigned FirstVc = Vnet * VCS_PER_VNET;

    logic [  RankW-1:0] rank;
    logic [  RankW-1:0] pick;
    logic [NUM_VCS-1:0] prio_d;
    logic [NUM_VCS-1:0] prio_q;

    // Rank among the earlier waiting input VCs of the same virtual network and port.
    always_comb begin
      rank = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (route_oh[k][p]) begin
          rank = rank | rank_at[p][k];
        end
      end
    end

    always_comb begin
      pick   = rank + rot_q;
      prio_d = '0;
      for (int unsigned i = 0; i < VCS_PER_VNET; i++) begin
        if (pick == RankW'(i)) begin
          prio_d[FirstVc+i] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        prio_q <= NUM_VCS'(1) << FirstVc;
      end else begin
        prio_q <= prio_d;
      end
    end

    // Escape reservation for a response head that may also take the adaptive VC.
    if ((Vnet == int'(VNET_RSP)) && (k % NUM_VCS != int'(VC_RSP_ESCAPE))) begin : g_resv
      logic esc_here;
      assign esc_here = (req_port[k] & esc_at_port) != '0;
      assign prio[k]  = esc_here ? (NUM_VCS'(1) << VC_RSP_ADAPTIVE) : prio_q;
    end else begin : g_rank_only
      assign prio[k] = prio_q;
    end
  end

endmodule
