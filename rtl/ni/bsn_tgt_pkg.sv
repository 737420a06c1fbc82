// bsn_tgt_pkg: definitions shared by the parts of the target NI (bsn_tgt_ni).
// Function: the starvation-guard length of the class selection, the size of the write data
// buffer, and the response fields that the request tracker returns to the response
// packetizer for an R or B lookup.
// Latency: none (definitions only). Handshakes: none.
package bsn_tgt_pkg;
  import bsn_pkg::*;

  // High-class packets that may pass a waiting low-class packet before one low-class packet goes.
  localparam int unsigned HI_BURST = 4;

  // Write data buffer: two packets of the largest size, a power of two so that its pointers
  // wrap without a compare.
  localparam int unsigned WDB_BEATS = 2 * MAX_PKT_BEATS;
  localparam int unsigned WDB_CNT_W = $clog2(WDB_BEATS + 1);

  // Arrays above this size go through the RAM wrapper; smaller ones are flops.
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

  // Response fields kept per tracker entry.
  typedef struct packed {
    coord_t                 src_x;   // request source = response destination
    coord_t                 src_y;
    port_e                  route;   // XY output port of the response at this router
    logic [TAG_W-1:0]       tag;
    gen_t                   gen;     // txn.gen of the request, returned in every response
    logic [STREAM_W-1:0]    stream;
    logic [QOS_LEVEL_W-1:0] qos;     // QoS level of the request
    logic                   exok;    // exclusive write that the monitor passed: OKAY -> EXOKAY
  } rsp_info_t;

  // Response code of a B: a write that the exclusive monitor passed returns OKAY as EXOKAY.
  function automatic axi_resp_e excl_bresp(axi_resp_e resp, logic exok);
    return (exok && resp == RESP_OKAY) ? RESP_EXOKAY : resp;
  endfunction

endpackage
