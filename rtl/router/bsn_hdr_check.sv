// bsn_hdr_check: header check and route filter of one router input port, beside the input
// unit's buffer-write stage (error-protection document, header protection).
// Function: for a head flit on the input link: the check (with hpar_en) reports routing bits
// [23:0] of odd parity as a header error (HDR_RTR) with the flit's VC; the route filter
// replaces a route field that names a port not built at this router (values 5-7, or a port at
// the mesh edge) by the route toward the destination limited to the mesh (a destination outside
// it is taken as the nearest edge node) that the route computation gives, R(C, D, M) of node
// bypass (plain XY with no map applied), and by PORT_L when that port is not built; the
// head as the VC FIFO stores it carries the filtered route and its hpar with the parity of the
// incoming route taken out, so that switch traversal adds only the parity of the outgoing route
// (the outgoing hpar is then the incoming hpar corrected for the route rewrite, and a bad
// header stays bad at every later check). Other flits pass unchanged.
// Latency: the filtered route and the stored head are combinational, into the FIFO write and
// the route register of the input unit (no added cycle); the error event is registered: a
// one-cycle pulse in the cycle after the head is on the link.
// Handshakes: none (the link has no ready).
module bsn_hdr_check
  import bsn_pkg::*;
#(
    parameter int unsigned                 MESH_X      = 4,
    parameter int unsigned                 MESH_Y      = 4,
    parameter logic        [NUM_PORTS-1:0] PORTS_BUILT = '1  // index = port_e
) (
    // Clock and synchronous reset
    input  logic                         clk,
    input  logic                         rst,
    // Position of the router in the mesh (straps, constant)
    input  coord_t                       tile_x,
    input  coord_t                       tile_y,
    // Header check enable (RAS_CTRL.HPAR_EN, noc_clk)
    input  logic                         hpar_en,
    // Applied fault configuration (node bypass; noc_clk, changes only while drained)
    input  byp_cfg_t                     fault_cfg,
    // Flit on the input link: valid, type, VC and its low ROUTE_HDR_W data bits
    input  logic                         in_valid,
    input  flit_type_e                   in_ftype,
    input  vc_t                          in_vc,
    input  logic       [ROUTE_HDR_W-1:0] in_low,
    // Filtered route of the head on the link, and the low bits of the flit as the FIFO stores
    // them (a head rewritten as above, any other flit unchanged)
    output port_e                        fix_route,
    output logic       [ROUTE_HDR_W-1:0] store_low,
    // Header error event (registered): a head with bad routing parity on VC err_vc
    output logic                         err_valid,
    output vc_t                          err_vc
);
  localparam coord_t MaxX = coord_t'(MESH_X - 1);
  localparam coord_t MaxY = coord_t'(MESH_Y - 1);

  if ((MESH_X < 1) || (MESH_Y < 1) || (MESH_X > 2 ** COORD_W) || (MESH_Y > 2 ** COORD_W))
  begin : g_bad_mesh
    $error("bsn_hdr_check: MESH_X and MESH_Y must be 1 to 2**COORD_W");
  end
  if (!PORTS_BUILT[PORT_L]) begin : g_bad_ports
    $error("bsn_hdr_check: the local port must be built");
  end

  // Port p exists at this router (the encodings above PORT_W never do).
  function automatic logic port_built(port_e p);
    case (p)
      PORT_L:  return PORTS_BUILT[PORT_L];
      PORT_N:  return PORTS_BUILT[PORT_N];
      PORT_E:  return PORTS_BUILT[PORT_E];
      PORT_S:  return PORTS_BUILT[PORT_S];
      PORT_W:  return PORTS_BUILT[PORT_W];
      default: return 1'b0;
    endcase
  endfunction

  route_hdr_t in_hdr;
  logic       is_head;
  coord_t     lim_x;
  coord_t     lim_y;
  port_e      rc_port;
  route_hdr_t stored;

  assign in_hdr  = route_hdr_t'(in_low);
  assign is_head = flit_is_head(in_ftype);

  // Route toward the destination limited to the mesh, by the routing function of the route
  // computation (the fault-aware R with a map applied, XY without one), so that a filtered head
  // never takes a port toward a failed router (always built at a router inside the mesh; PORT_L
  // stands in for it otherwise).
  assign lim_x   = (in_hdr.dst_x > MaxX) ? MaxX : in_hdr.dst_x;
  assign lim_y   = (in_hdr.dst_y > MaxY) ? MaxY : in_hdr.dst_y;
  assign rc_port = bsn_byp_pkg::fault_route(tile_x, tile_y, lim_x, lim_y, fault_cfg);

  always_comb begin
    fix_route = in_hdr.route;
    if (!port_built(in_hdr.route)) begin
      fix_route = port_built(rc_port) ? rc_port : PORT_L;
    end
  end

  // Stored head: the filtered route, hpar with the incoming route's parity removed.
  always_comb begin
    stored       = in_hdr;
    stored.route = fix_route;
    stored.hpar  = bsn_ras_pkg::hdr_hpar_reroute(in_hdr.hpar, in_hdr.route, PORT_L);
  end

  assign store_low = is_head ? ROUTE_HDR_W'(stored) : in_low;

  // Check: one XOR tree over the routing bits of the head on the link.
  logic err_d;

  assign err_d = hpar_en && in_valid && is_head && !bsn_ras_pkg::hdr_routing_ok(in_low);

  bsn_err_event #(
      .INFO_W($bits(vc_t))
  ) u_err (
      .clk   (clk),
      .rst   (rst),
      .fire  (err_d),
      .info  (in_vc),
      .valid (err_valid),
      .info_q(err_vc)
  );

endmodule
