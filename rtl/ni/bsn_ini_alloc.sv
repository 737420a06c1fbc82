// Reorder-slot allocation of the initiator NI: one part per cycle from the read or write path.
//
// Function: the reorder buffer offers one free slot per cycle (free_valid, free_slot). When both
// request paths have a part ready, a round-robin arbiter alternates between them part by part;
// the granted part takes the offered slot and its attributes drive the slot interface. The
// first part of an unmapped request raises the decode-error event in the next cycle.
// Latency: rd_gnt/wr_gnt and alloc_* are combinational in the cycle of the request; the
// decode-error event is a registered one-cycle pulse in the cycle after the allocation.
// Handshakes: a grant only with free_valid and the request of that side; at most one grant per
// cycle, so at most one allocation and one decode-error event per cycle.
module bsn_ini_alloc #(
    parameter int unsigned AXI_ID_W       = 8,
    parameter int unsigned ID_TRK_ENTRIES = 16,
    parameter int unsigned STREAM_IDX_W   = $clog2(ID_TRK_ENTRIES)
) (
    // Clock and synchronous reset
    input  logic                                             clk,
    input  logic                                             rst,
    // Initiator index in decode-error events (strap, constant)
    input  logic                   [                    3:0] ini_index,
    // Read path part
    input  logic                                             rd_req,
    output logic                                             rd_gnt,
    input  bsn_pkg::req_hdr_t                                rd_hdr,
    input  logic                   [           AXI_ID_W-1:0] rd_id,
    input  logic                                             rd_decerr,
    input  logic                                             rd_refused,
    input  logic                                             rd_first,
    input  logic                                             rd_last,
    input  logic                                             rd_vc_class,
    input  logic                   [bsn_pkg::ERR_KIND_W-1:0] rd_err_kind,
    // Write path part
    input  logic                                             wr_req,
    output logic                                             wr_gnt,
    input  bsn_pkg::req_hdr_t                                wr_hdr,
    input  logic                   [           AXI_ID_W-1:0] wr_id,
    input  logic                                             wr_decerr,
    input  logic                                             wr_refused,
    input  logic                                             wr_first,
    input  logic                                             wr_last,
    input  logic                                             wr_rslot,      // R slot of an atomic
    input  logic                                             wr_vc_class,
    input  logic                   [bsn_pkg::ERR_KIND_W-1:0] wr_err_kind,
    input  logic                   [                    4:0] wr_bcnt,       // B count of the part
    // Reorder buffer slot offer and allocation (bsn_rob_if, ni side)
    input  logic                                             free_valid,
    output logic                                             alloc_valid,
    output logic                                             alloc_write,
    output logic                   [           AXI_ID_W-1:0] alloc_id,
    output logic                   [       STREAM_IDX_W-1:0] alloc_stream,
    output logic                   [ bsn_pkg::PKT_LEN_W-1:0] alloc_len,
    output logic                                             alloc_last,
    output logic                                             alloc_decerr,
    output logic                                             alloc_slverr,
    output logic                                             alloc_vc,
    output logic                   [                    4:0] alloc_bcnt,
    // Decode-error event
    output logic                                             decerr_valid,
    output bsn_pkg::decerr_event_t                           decerr_info
);
  import bsn_pkg::*;

  localparam int unsigned SideRd = 0;
  localparam int unsigned SideWr = 1;

  logic [1:0] side_req;
  logic [1:0] side_gnt;
  logic       any_gnt;

  assign side_req[SideRd] = rd_req;
  assign side_req[SideWr] = wr_req;

  bsn_arb_rr #(
      .N(2)
  ) u_side_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (side_req),
      .update(free_valid),
      .gnt   (side_gnt)
  );

  assign rd_gnt  = free_valid && side_gnt[SideRd];
  assign wr_gnt  = free_valid && side_gnt[SideWr];
  assign any_gnt = rd_gnt || wr_gnt;

  // Attributes of the granted part.
  req_hdr_t                sel_hdr;
  logic     [AXI_ID_W-1:0] sel_id;
  logic                    sel_decerr;
  logic                    sel_refused;
  logic                    sel_first;

  assign sel_hdr      = wr_gnt ? wr_hdr : rd_hdr;
  assign sel_id       = wr_gnt ? wr_id : rd_id;
  assign sel_decerr   = wr_gnt ? wr_decerr : rd_decerr;
  assign sel_refused  = wr_gnt ? wr_refused : rd_refused;
  assign sel_first    = wr_gnt ? wr_first : rd_first;

  assign alloc_valid  = any_gnt;
  // The R slot of an atomic is a read slot allocated from the write path.
  assign alloc_write  = wr_gnt && !wr_rslot;
  assign alloc_id     = sel_id;
  assign alloc_stream = sel_hdr.txn.stream[STREAM_IDX_W-1:0];
  assign alloc_len    = sel_hdr.len;
  assign alloc_last   = wr_gnt ? wr_last : rd_last;
  assign alloc_decerr = sel_decerr;
  assign alloc_slverr = sel_refused;
  assign alloc_vc     = wr_gnt ? wr_vc_class : rd_vc_class;
  // B responses that complete the slot: the destinations of a multicast write, 1 otherwise.
  assign alloc_bcnt   = wr_gnt ? wr_bcnt : 5'd1;

  // Error event (decode error or refused exclusive): one per AXI transaction, at the allocation
  // of its first part.
  logic          decerr_valid_q;
  logic          decerr_fire;
  decerr_event_t decerr_info_q;

  assign decerr_fire = any_gnt && sel_decerr && sel_first;

  always_ff @(posedge clk) begin
    if (rst) begin
      decerr_valid_q <= 1'b0;
    end else begin
      decerr_valid_q <= decerr_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (decerr_fire) begin
      decerr_info_q.addr     <= sel_hdr.addr;
      decerr_info_q.id       <= ERR_ID_W'(sel_id);
      decerr_info_q.is_write <= wr_gnt;
      decerr_info_q.ini      <= ini_index;
      decerr_info_q.kind     <= wr_gnt ? wr_err_kind : rd_err_kind;
    end
  end

  assign decerr_valid = decerr_valid_q;
  assign decerr_info  = decerr_info_q;

  // The remaining header fields travel in the injection queues.
  logic unused_hdr;
  assign unused_hdr = ^{sel_hdr.rsvd, sel_hdr.axqos, sel_hdr.lock, sel_hdr.prot, sel_hdr.cache,
                        sel_hdr.burst, sel_hdr.size, sel_hdr.txn.tag, sel_hdr.txn.rsvd,
                        sel_hdr.txn.tpar, sel_hdr.txn.gen, sel_hdr.axi_id, sel_hdr.atop,
                        sel_hdr.rt};

endmodule
