// bsn_router_mcast: multicast branch state of one request input VC of the router.
// Function: for the packet at the front of the VC: the multicast flag, the pending-branch set
// (loaded from the head's port set, limited to the built ports, PORT_L when none is left), the
// last-branch flag, whether the head is also a tail, the branch that follows the current one
// (cyclic order E, W, N, S, L over the pending set) and the first branch of a loading head;
// the branch of the flit granted last (for its header rewrite at its read) and the rewritten
// low header bits of the front head (bsn_router_pkg::mcast_rewrite).
// Latency: flags, pending set and granted branch are registers; first_port and the rewrite are
// combinational (the rewrite from the front head, the granted branch and the straps, in switch
// traversal); after_port is combinational from registers and the current branch (a register of
// the input unit).
// Handshakes: load when a head becomes the front packet; done when the current branch's tail is
// granted (a branch other than the last leaves the set); gnt when a flit of the VC is granted.
module bsn_router_mcast
  import bsn_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned                 MESH_X      = 4,
    parameter logic        [NUM_PORTS-1:0] PORTS_BUILT = '1  // of the router, index = port_e
) (
    // Clock and synchronous reset
    input  logic                              clk,
    input  logic                              rst,
    // Position of the router (straps, constant)
    input  coord_t                            tile_x,
    input  coord_t                            tile_y,
    // A head becomes the front packet: its routing fields and type
    input  logic                              load,
    input  logic       [     ROUTE_HDR_W-1:0] load_low,
    input  flit_type_e                        load_ftype,
    // Current branch (the input VC's registered port) and its events
    input  port_e                             cur,
    input  logic                              done,        // its tail granted
    input  logic                              gnt,         // a flit of the VC granted
    // Front packet state
    output logic                              mc,          // multicast packet
    output logic                              last,        // the current branch is the last
    output logic                              head_tail,   // its head is also its tail
    output port_e                             first_port,  // first branch of the loading head
    output logic                              load_mc,     // the loading head is multicast
    output port_e                             after_port,  // branch that follows cur
    // Switch traversal: the front head and its rewritten low bits for the granted branch
    input  logic       [MCAST_HDR_USED_W-1:0] front_low,
    output logic       [MCAST_HDR_USED_W-1:0] out_low
);

  localparam logic [NUM_PORTS-1:0] Built = PORTS_BUILT;

  mcast_route_hdr_t                 load_hdr;
  logic             [NUM_PORTS-1:0] load_pend;
  logic             [NUM_PORTS-1:0] pend_q;
  logic             [NUM_PORTS-1:0] pend_d;
  logic             [NUM_PORTS-1:0] rest;
  logic                             mc_q;
  logic                             mc_d;
  logic                             last_q;
  logic                             last_d;
  logic                             ht_q;
  logic                             ht_d;
  port_e                            gnt_port_q;

  // A port set that names no built port (a header error) leaves on the local port.
  assign load_hdr = mcast_route_hdr_t'(load_low);
  assign load_mc = load_hdr.mcast;
  assign load_pend = ((load_hdr.ports & Built) != '0) ? (load_hdr.ports & Built) : port_onehot(
      PORT_L
  );
  assign first_port = mcast_first(load_pend);

  // Branches left besides the current one; the next branch in the cyclic order.
  assign rest = pend_q & ~port_onehot(cur);
  assign after_port = mcast_after(rest, cur);

  always_comb begin
    pend_d = pend_q;
    mc_d   = mc_q;
    last_d = last_q;
    ht_d   = ht_q;
    if (load) begin
      mc_d   = load_mc;
      pend_d = load_pend;
      last_d = one_port(load_pend);
      ht_d   = flit_is_tail(load_ftype);
    end else if (done && mc_q && !last_q) begin
      pend_d = rest;
      last_d = one_port(rest);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      mc_q   <= 1'b0;
      pend_q <= '0;
      last_q <= 1'b0;
      ht_q   <= 1'b0;
    end else begin
      mc_q   <= mc_d;
      pend_q <= pend_d;
      last_q <= last_d;
      ht_q   <= ht_d;
    end
  end

  // Branch of the granted flit: the current branch moves on at a tail's grant, before its read.
  always_ff @(posedge clk) begin
    if (gnt) begin
      gnt_port_q <= cur;
    end
  end

  assign mc        = mc_q;
  assign last      = last_q;
  assign head_tail = ht_q;
  assign out_low   = mcast_rewrite(MESH_X, tile_x, tile_y, gnt_port_q, front_low);

  // Of the loading head only the multicast flag and the port set are used here.
  logic unused_load;
  assign unused_load = ^load_hdr;

endmodule
