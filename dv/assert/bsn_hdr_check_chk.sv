// Bound checker of bsn_hdr_check (bound into every instance by bsn_router_bind.sv).
// Route filter: the filtered route of a head names a built port; a built route passes
// unchanged; a head is stored with the filtered route and its hpar without the incoming route's
// parity (every other bit unchanged), any other flit unchanged. Event: err_valid exactly in the
// cycle after a valid head of odd routing parity with the check enabled, with that flit's VC.
// Checks start after the first reset and are off while rst is high.
module bsn_hdr_check_chk
  import bsn_pkg::*;
#(
    parameter int unsigned                 MESH_X      = 4,
    parameter int unsigned                 MESH_Y      = 4,
    parameter logic        [NUM_PORTS-1:0] PORTS_BUILT = '1
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         hpar_en,
    input logic                         in_valid,
    input flit_type_e                   in_ftype,
    input vc_t                          in_vc,
    input logic       [ROUTE_HDR_W-1:0] in_low,
    input port_e                        fix_route,
    input logic       [ROUTE_HDR_W-1:0] store_low,
    input logic                         err_valid,
    input vc_t                          err_vc
);
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  function automatic bit built(port_e p);
    return (int'(p) < NUM_PORTS) && PORTS_BUILT[p];
  endfunction

  route_hdr_t in_hdr;
  route_hdr_t st_hdr;
  logic       head;
  logic       bad;

  assign in_hdr = route_hdr_t'(in_low);
  assign st_hdr = route_hdr_t'(store_low);
  assign head   = in_valid && flit_is_head(in_ftype);
  assign bad    = hpar_en && head && (^in_low);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_route_built :
  assert property (head |-> built(fix_route))
  else $error("bsn_hdr_check_chk: filtered route %0d names a port not built", fix_route);

  a_route_kept :
  assert property (head && built(in_hdr.route) |-> fix_route == in_hdr.route)
  else $error("bsn_hdr_check_chk: a built route was replaced");

  a_store_head :
  assert property (head |-> st_hdr.route == fix_route &&
      st_hdr.hpar == (in_hdr.hpar ^ (^in_hdr.route)) &&
      store_low[ROUTE_HDR_W-2:0] == {in_low[ROUTE_HDR_W-2:10], fix_route, in_low[6:0]})
  else $error("bsn_hdr_check_chk: stored head differs from the filtered incoming head");

  a_store_other :
  assert property (in_valid && !flit_is_head(in_ftype) |-> store_low == in_low)
  else $error("bsn_hdr_check_chk: a flit other than a head was changed");

  a_err_after_bad :
  assert property (bad |-> ##1 (err_valid && err_vc == $past(in_vc)))
  else $error("bsn_hdr_check_chk: no error event (or a wrong VC) after a bad head");

  a_err_only_bad :
  assert property (!bad |-> ##1 !err_valid)
  else $error("bsn_hdr_check_chk: error event without a bad head");

endmodule
