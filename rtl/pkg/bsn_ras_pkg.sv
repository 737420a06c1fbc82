// bsn_ras_pkg: definitions of the error-protection functions (data parity and poison per 64-bit
// granule, header parity, response timeout): granule sizes, the parity functions that every
// generator and checker shares, the error kinds and the error event that a detecting unit
// reports to the register block's error log.
// Latency: none (definitions only). Handshakes: none.
package bsn_ras_pkg;
  import bsn_pkg::*;

  // One parity bit and one poison bit per granule of a data beat (AXI5: one poison bit per 64
  // data bits, at least one).
  localparam int unsigned GRAN_W = 64;
  localparam int unsigned MAX_DATA_W = 128;
  localparam int unsigned MAX_GRANS = MAX_DATA_W / GRAN_W;

  // Granules of a data width (a 32-bit beat has one, the granule it lies in).
  function automatic int unsigned grans(int unsigned data_w);
    return (data_w <= GRAN_W) ? 1 : data_w / GRAN_W;
  endfunction

  // Even parity of every granule of a beat of up to MAX_DATA_W bits (zero-extended by the caller;
  // the bits of absent granules are zero).
  function automatic logic [MAX_GRANS-1:0] gran_parity(logic [MAX_DATA_W-1:0] d);
    logic [MAX_GRANS-1:0] p;
    for (int unsigned g = 0; g < MAX_GRANS; g++) begin
      p[g] = ^d[g*GRAN_W+:GRAN_W];
    end
    return p;
  endfunction

  // Error kinds, as RAS_LOG.KIND reports them.
  localparam int unsigned RAS_KIND_W = 3;
  typedef enum logic [RAS_KIND_W-1:0] {
    RAS_DATA_W  = 3'd0,  // data parity at a target NI's W output
    RAS_DATA_R  = 3'd1,  // data parity at a reorder buffer's R output
    RAS_HDR_RTR = 3'd2,  // header parity at a router input
    RAS_HDR_TGT = 3'd3,  // header error at a target NI
    RAS_HDR_INI = 3'd4,  // header error at an initiator NI
    RAS_TIMEOUT = 3'd5,  // initiator NI response timeout
    RAS_LATE    = 3'd6   // late response dropped
  } ras_kind_e;
  localparam int unsigned RAS_NUM_KINDS = 7;

  // Where an error was seen: node, router input port (port L for an NI), VC.
  typedef struct packed {
    node_id_t node;
    port_e    port;
    vc_t      vc;
  } ras_loc_t;

  // Header protection (packet header, low bits first): hpar (bit HPAR_BIT) is the even parity of
  // the routing bits below it, so the routing bits [HPAR_BIT:0] of a good header have even
  // parity; tpar (bit TPAR_BIT) is the even parity of the header bits above the routing fields
  // other than tpar itself: [HDR_W-1:ROUTE_HDR_W] of a request, [RSP_HDR_USED_W-1:ROUTE_HDR_W]
  // of a response (the upper half of a response header is never sent).
  localparam int unsigned HPAR_BIT = ROUTE_HDR_W - 1;  // 23
  localparam int unsigned TPAR_BIT = ROUTE_HDR_W + 11;  // 35, txn_hdr_t.tpar

  // hpar of a header whose routing bits below HPAR_BIT are r.
  function automatic logic hdr_hpar(logic [HPAR_BIT-1:0] r);
    return ^r;
  endfunction

  // tpar of a header h (its tpar bit is ignored); is_rsp selects the response extent.
  function automatic logic hdr_tpar(logic [HDR_W-1:0] h, logic is_rsp);
    logic [HDR_W-1:0] m;
    m                  = h;
    m[TPAR_BIT]        = 1'b0;
    m[ROUTE_HDR_W-1:0] = '0;
    if (is_rsp) m[HDR_W-1:RSP_HDR_USED_W] = '0;
    return ^m;
  endfunction

  // The header h with both protection bits generated.
  function automatic logic [HDR_W-1:0] hdr_protect(logic [HDR_W-1:0] h, logic is_rsp);
    logic [HDR_W-1:0] p;
    p           = h;
    p[HPAR_BIT] = hdr_hpar(h[HPAR_BIT-1:0]);
    p[TPAR_BIT] = hdr_tpar(h, is_rsp);
    return p;
  endfunction

  // Checks: 1 when the routing bits [HPAR_BIT:0] (as every router reads them) are good, and when
  // the tpar of the whole header h is good.
  function automatic logic hdr_routing_ok(logic [HPAR_BIT:0] r);
    return ~^r;
  endfunction

  function automatic logic hdr_tpar_ok(logic [HDR_W-1:0] h, logic is_rsp);
    return h[TPAR_BIT] == hdr_tpar(h, is_rsp);
  endfunction

  // hpar of a head whose route field a router rewrites: the incoming hpar corrected by the parity
  // of the old and the new route, so an error elsewhere in the routing bits is still seen later.
  function automatic logic hdr_hpar_reroute(logic hpar_in, port_e old_route, port_e new_route);
    return hpar_in ^ (^old_route) ^ (^new_route);
  endfunction

  // Error injection request to one NI (bsn_noc qualifies ARM with the NI's node): flip, once, the
  // chosen generated bit of the next flit of that kind the NI sends.
  localparam int unsigned INJ_KIND_W = 2;
  typedef enum logic [INJ_KIND_W-1:0] {
    INJ_DPAR = 2'd0,  // data parity of granule gran of the next data beat (W or R)
    INJ_HPAR = 2'd1,  // hpar of the next header
    INJ_TPAR = 2'd2   // tpar of the next header
  } inj_kind_e;

endpackage
