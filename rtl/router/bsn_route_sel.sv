// bsn_route_sel: adaptive route selection of one response head on the adaptive VC.
// Function: among the productive ports of the head (at most one x port, E or W, and one y port,
// N or S; PORT_L alone when the packet has arrived), the ports whose adaptive output VC is
// available (free and with a credit) compete: of two, the one with the lower congestion value;
// on equal values the one with more credits on its adaptive VC; on equal credits the XY port. Of
// one, that one. With none, the XY port and the escape-fallback flag (the head then waits for
// the escape VC of its XY port or the adaptive VC there, whichever frees first).
// Latency: combinational; the input unit registers the result (the selector is never in series
// with the allocators). Handshakes: none.
module bsn_route_sel
  import bsn_pkg::*;
#(
    parameter int unsigned CRD_W = 3
) (
    // Head: productive ports (bsn_pkg::productive_ports) and its XY port (route field)
    input  logic  [NUM_PORTS-1:0] prod,
    input  port_e                 xy_port,
    // Adaptive VC of every output port: available, credit count, congestion value
    input  logic  [NUM_PORTS-1:0] adp_avail,
    input  logic  [    CRD_W-1:0] adp_crd  [NUM_PORTS],
    input  cong_t                 cong     [NUM_PORTS],
    // Selection
    output port_e                 sel_port,
    output logic                  escape_fb
);

  // Candidate in x and candidate in y (at most one productive direction each).
  logic              x_avail;
  port_e             x_port;
  cong_t             x_cong;
  logic  [CRD_W-1:0] x_crd;
  logic              y_avail;
  port_e             y_port;
  cong_t             y_cong;
  logic  [CRD_W-1:0] y_crd;
  logic              l_avail;

  assign x_avail = (prod[PORT_E] && adp_avail[PORT_E]) || (prod[PORT_W] && adp_avail[PORT_W]);
  assign x_port  = prod[PORT_E] ? PORT_E : PORT_W;
  assign x_cong  = prod[PORT_E] ? cong[PORT_E] : cong[PORT_W];
  assign x_crd   = prod[PORT_E] ? adp_crd[PORT_E] : adp_crd[PORT_W];
  assign y_avail = (prod[PORT_N] && adp_avail[PORT_N]) || (prod[PORT_S] && adp_avail[PORT_S]);
  assign y_port  = prod[PORT_N] ? PORT_N : PORT_S;
  assign y_cong  = prod[PORT_N] ? cong[PORT_N] : cong[PORT_S];
  assign y_crd   = prod[PORT_N] ? adp_crd[PORT_N] : adp_crd[PORT_S];
  assign l_avail = prod[PORT_L] && adp_avail[PORT_L];

  always_comb begin
    sel_port  = xy_port;
    escape_fb = 1'b0;
    if (x_avail && y_avail) begin
      if (x_cong < y_cong) begin
        sel_port = x_port;
      end else if (y_cong < x_cong) begin
        sel_port = y_port;
      end else if (x_crd > y_crd) begin
        sel_port = x_port;
      end else if (y_crd > x_crd) begin
        sel_port = y_port;
      end
    end else if (x_avail) begin
      sel_port = x_port;
    end else if (y_avail) begin
      sel_port = y_port;
    end else if (!l_avail) begin
      escape_fb = 1'b1;
    end
  end

endmodule
