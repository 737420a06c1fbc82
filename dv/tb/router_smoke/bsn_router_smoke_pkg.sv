// bsn_router_smoke_pkg: packet class of the router bring-up test.
// Function: one packet as the test's NI model injects it: source, destination, VC, QoS, and its
// flits (type, payload, sideband) built from a unique packet id. The head carries the routing
// fields with the route at the first router (bsn_pkg::xy_route); every flit carries the id in its
// top 32 bits so that the ejection side can identify it.
// Latency: none. Handshakes: none.
package bsn_router_smoke_pkg;
  import bsn_pkg::*;

  class bsn_router_smoke_packet #(
      parameter int unsigned FLIT_W = 128
  );
    int unsigned                id;
    int unsigned                src;
    int unsigned                dst;
    int unsigned                vc;
    int unsigned                len;
    int unsigned                seq;  // per (src, dst, vc) stream
    int unsigned                inject_at;  // earliest injection cycle
    int unsigned                sent_at;  // cycle of the head on the local input link
    logic        [  FLIT_W-1:0] data                                                           [];
    logic        [FLIT_W/8-1:0] side                                                           [];
    bit                         bad_par;  // head sent with odd routing parity (a header error)

    function new(int unsigned id, int unsigned src, int unsigned dst, int unsigned vc,
                 int unsigned len, int unsigned qos, int unsigned mesh_x);
      route_hdr_t hdr;
      this.id      = id;
      this.src     = src;
      this.dst     = dst;
      this.vc      = vc;
      this.len     = len;
      data         = new[len];
      side         = new[len];
      hdr          = '0;
      hdr.src_x    = coord_t'(src % mesh_x);
      hdr.src_y    = coord_t'(src / mesh_x);
      hdr.dst_x    = coord_t'(dst % mesh_x);
      hdr.dst_y    = coord_t'(dst / mesh_x);
      hdr.vnet     = vnet_e'(vc / VCS_PER_VNET);
      hdr.qos      = QOS_LEVEL_W'(qos);
      hdr.pkt_type = (vc < VCS_PER_VNET) ? PKT_WR_REQ : PKT_RD_RSP;
      hdr.route    = xy_route(hdr.src_x, hdr.src_y, hdr.dst_x, hdr.dst_y);
      // hpar: even parity of the other routing bits (error-protection document).
      hdr.hpar     = ^hdr[ROUTE_HDR_W-2:0];
      for (int unsigned i = 0; i < len; i++) begin
        for (int unsigned w = 0; w < FLIT_W / 32; w++) begin
          data[i][w*32+:32] = $urandom();
        end
        side[i]               = (FLIT_W / 8)'($urandom());
        data[i][FLIT_W-1-:32] = id;
      end
      data[0][ROUTE_HDR_W-1:0] = hdr;
    endfunction

    // Route field r at the first router (route filter test): a value that names no port there;
    // with odd, the head's hpar is left wrong (routing parity odd), else it is regenerated.
    function void set_bad_route(port_e r, bit odd);
      route_hdr_t hdr;
      hdr                      = route_hdr_t'(data[0][ROUTE_HDR_W-1:0]);
      hdr.route                = r;
      hdr.hpar                 = (^hdr[ROUTE_HDR_W-2:0]) ^ odd;
      data[0][ROUTE_HDR_W-1:0] = hdr;
      bad_par                  = odd;
    endfunction

    function flit_type_e ftype(int unsigned i);
      if (len == 1) return FLIT_HEAD_TAIL;
      if (i == 0) return FLIT_HEAD;
      if (i == len - 1) return FLIT_TAIL;
      return FLIT_BODY;
    endfunction
  endclass

endpackage
