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

endpackage
