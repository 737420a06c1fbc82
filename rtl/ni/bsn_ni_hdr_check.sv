// bsn_ni_hdr_check: header check of a network interface's ejection (error-protection
// document, header protection), for the target NI (request network) and the initiator NI
// (response network).
// Function: a header is bad when the check is enabled and any of: its routing bits [23:0] have
// odd parity (hpar), tpar does not match the header bits above the routing fields (a request's
// bits [127:24], a response's bits [63:24]), its destination is not this node, or its virtual
// network, packet type or VC is not one of the network it arrived on (requests: read, write,
// atomic on VC 0 or 1; responses: read, write on VC 2 or 3). With MCAST (the invalidation NI) the
// request network's types are a write and a multicast invalidation only; a multicast header
// (mcast bit set) is read as mcast_hdr_t: its destination set must be this node alone (the
// local branch of the last router). hdr_bad is combinational from the header; the error event is
// registered: err_valid is a one-cycle pulse in the cycle after a check (check_fire) of a bad
// header, with the VC given at the check.
// Latency: hdr_bad combinational (an XOR tree of up to 104 bits and two 3-bit compares); event
// one cycle. Handshakes: none; check_fire is high for one cycle per packet (its decision).
module bsn_ni_hdr_check
  import bsn_pkg::*;
#(
    parameter bit          IS_RSP = 1'b0,  // 0: request network (target NI), 1: response network
    parameter bit          MCAST  = 1'b0,  // request network at an invalidation NI
    parameter int unsigned MESH_X = 4      // node id = y * MESH_X + x (MCAST only)
) (
    // Clock and synchronous reset
    input  logic               clk,
    input  logic               rst,
    // This node's coordinates (straps, constant) and the check enable (RAS_CTRL.HPAR_EN)
    input  coord_t             node_x,
    input  coord_t             node_y,
    input  logic               hpar_en,
    // Header under check (a response's upper half is ignored), its VC, and its decision
    input  logic   [HDR_W-1:0] hdr,
    input  vc_t                hdr_vc,
    input  logic               check_fire,
    // Result: bad header (combinational) and the registered error event
    output logic               hdr_bad,
    output logic               err_valid,
    output vc_t                err_vc
);
  route_hdr_t rt;
  logic       par_ok;
  logic       dst_ok;
  logic       type_ok;
  logic       vc_ok;

  assign rt = route_hdr_t'(hdr[ROUTE_HDR_W-1:0]);
  // The parity covers every routing bit; the other fields are not compared.
  logic unused_rt;
  assign unused_rt = ^{rt.hpar, rt.mcast, rt.src_y, rt.src_x, rt.route, rt.qos};
  assign par_ok = bsn_ras_pkg::hdr_routing_ok(
      hdr[ROUTE_HDR_W-1:0]
  ) && bsn_ras_pkg::hdr_tpar_ok(
      hdr, IS_RSP
  );
  // A multicast header's destination set sits above the transaction fields.
  mcast_hdr_t mh;
  logic       is_mc;
  node_id_t   own_id;

  assign mh = mcast_hdr_t'(hdr);
  assign is_mc = MCAST && rt.mcast;
  assign own_id = node_id_t'(32'(node_y) * MESH_X + 32'(node_x));
  assign dst_ok = is_mc ? (mh.dst_mask == (mcast_mask_t'(1) << own_id)) :
                          ((rt.dst_x == node_x) && (rt.dst_y == node_y));
  logic unused_mh;
  assign unused_mh = ^{mh.rsvd_hi, mh.len, mh.ofs, mh.txn, mh.rt};

  always_comb begin
    if (IS_RSP) begin
      type_ok = (rt.vnet == VNET_RSP) && ((rt.pkt_type == PKT_RD_RSP) ||
                                          (rt.pkt_type == PKT_WR_RSP));
    end else if (MCAST) begin
      type_ok = (rt.vnet == VNET_REQ) && (is_mc ? (rt.pkt_type == PKT_MCAST_INV) :
                                                  (rt.pkt_type == PKT_WR_REQ));
    end else begin
      type_ok = (rt.vnet == VNET_REQ) && ((rt.pkt_type == PKT_RD_REQ) ||
                                          (rt.pkt_type == PKT_WR_REQ) ||
                                          (rt.pkt_type == PKT_ATOMIC_REQ));
    end
  end

  assign vc_ok   = IS_RSP ? (hdr_vc >= vc_t'(VCS_PER_VNET)) : (hdr_vc < vc_t'(VCS_PER_VNET));
  assign hdr_bad = hpar_en && !(par_ok && dst_ok && type_ok && vc_ok);

  bsn_err_event #(
      .INFO_W($bits(vc_t))
  ) u_err (
      .clk   (clk),
      .rst   (rst),
      .fire  (check_fire && hdr_bad),
      .info  (hdr_vc),
      .valid (err_valid),
      .info_q(err_vc)
  );

endmodule
