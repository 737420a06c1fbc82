// Response tracker: conversion state of outstanding AXI requests, matched to responses by ID.
//
// Function: ENTRIES flop entries, each holding a request's ID, its fixed conversion information
// (INFO_W bits, written at allocation) and its progress state (STATE_W bits, written at
// allocation and by every update). Entries of one ID form a list in allocation order (head and
// tail flags, next index), so a lookup by ID returns the oldest outstanding entry of that ID:
// AXI returns the responses of one ID in request order, while responses of different IDs may
// come in any order or interleave beat by beat.
// Latency: a lookup is combinational from registers; an update or a free takes effect at the
// next clock edge, so back-to-back beats of one ID see each other's state without forwarding.
// Handshakes: alloc_valid is honoured only while alloc_ready (a registered not-full flag) is
// high. upd_valid writes upd_state into the entry that the lookup selects (ignored on a miss);
// upd_free with it releases the entry and makes the next entry of its ID the head.
// Hazards: an allocation whose ID matches an entry freed in the same cycle becomes head itself
// instead of being linked behind the leaving entry.
module bsn_axi_resp_trk #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned ID_W    = 8,
    parameter int unsigned INFO_W  = 8,
    parameter int unsigned STATE_W = 8
) (
    // Clock and synchronous reset (all entries free)
    input  logic               clk,
    input  logic               rst,
    // Allocation: a request accepted by the converter
    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [   ID_W-1:0] alloc_id,
    input  logic [ INFO_W-1:0] alloc_info,
    input  logic [STATE_W-1:0] alloc_state,
    // Lookup of the oldest outstanding entry of an ID
    input  logic [   ID_W-1:0] lkp_id,
    output logic               lkp_hit,
    output logic [ENTRIES-1:0] lkp_sel,      // one-hot entry, zero on a miss
    output logic [ INFO_W-1:0] lkp_info,
    output logic [STATE_W-1:0] lkp_state,
    // Update of the looked-up entry
    input  logic               upd_valid,
    input  logic [STATE_W-1:0] upd_state,
    input  logic               upd_free
);

  if (ENTRIES < 2) begin : g_bad_entries
    $error("bsn_axi_resp_trk: ENTRIES must be at least 2");
  end
  if ((ID_W < 1) || (INFO_W < 1) || (STATE_W < 1)) begin : g_bad_width
    $error("bsn_axi_resp_trk: ID_W, INFO_W and STATE_W must be at least 1");
  end

  localparam int unsigned IdxW = $clog2(ENTRIES);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [ENTRIES-1:0] vec_t;

  // Control state (reset) and entry contents (written with enables, not reset).
  vec_t               valid_q;
  vec_t               head_q;
  vec_t               tail_q;
  logic               full_q;
  idx_t               next_q       [ENTRIES];
  logic [   ID_W-1:0] id_q         [ENTRIES];
  logic [ INFO_W-1:0] info_q       [ENTRIES];
  logic [STATE_W-1:0] state_q      [ENTRIES];

  vec_t               valid_d;
  vec_t               head_d;
  vec_t               tail_d;
  vec_t               alloc_sel;
  idx_t               alloc_idx;
  logic               alloc_fire;
  vec_t               tail_hit;
  vec_t               link_sel;
  logic               alloc_head;
  vec_t               free_sel;
  logic               free_fire;
  logic               free_is_tail;
  idx_t               free_next;
  vec_t               promote_sel;
  vec_t               upd_sel;

  // ---------------------------------------------------------------------------------------------
  // Lookup: the head entry of the ID (at most one per ID).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      lkp_sel[j] = valid_q[j] && head_q[j] && (id_q[j] == lkp_id);
    end
  end

  always_comb begin
    lkp_info  = '0;
    lkp_state = '0;
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      lkp_info  = lkp_info | (info_q[j] & {INFO_W{lkp_sel[j]}});
      lkp_state = lkp_state | (state_q[j] & {STATE_W{lkp_sel[j]}});
    end
  end

  assign lkp_hit   = |lkp_sel;
  assign upd_sel   = lkp_sel & {ENTRIES{upd_valid}};
  assign free_fire = upd_valid && upd_free && lkp_hit;
  assign free_sel  = lkp_sel & {ENTRIES{upd_valid && upd_free}};

  // The entry that follows the leaving one in its ID list becomes head.
  always_comb begin
    free_is_tail = 1'b0;
    free_next    = '0;
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      free_is_tail = free_is_tail | (tail_q[j] && lkp_sel[j]);
      free_next    = free_next | (next_q[j] & {IdxW{lkp_sel[j]}});
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      promote_sel[j] = free_fire && !free_is_tail && (free_next == idx_t'(j));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation: lowest free entry, linked behind the tail of its ID unless that tail leaves now.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    alloc_sel = '0;
    alloc_idx = '0;
    for (int j = ENTRIES - 1; j >= 0; j--) begin
      if (!valid_q[j]) begin
        alloc_sel = vec_t'(1) << j;
        alloc_idx = idx_t'(j);
      end
    end
  end

  assign alloc_fire = alloc_valid && !full_q;

  always_comb begin
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      tail_hit[j] = valid_q[j] && tail_q[j] && (id_q[j] == alloc_id);
    end
  end

  assign link_sel   = tail_hit & ~free_sel;
  assign alloc_head = (link_sel == '0);

  // ---------------------------------------------------------------------------------------------
  // Next state of the list flags
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    valid_d = valid_q & ~free_sel;
    if (alloc_fire) begin
      valid_d = valid_d | alloc_sel;
    end
  end

  always_comb begin
    head_d = head_q | promote_sel;
    if (alloc_fire) begin
      head_d = (head_d & ~alloc_sel) | (alloc_sel & {ENTRIES{alloc_head}});
    end
  end

  always_comb begin
    tail_d = tail_q;
    if (alloc_fire) begin
      tail_d = (tail_d & ~link_sel) | alloc_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      full_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      full_q  <= (valid_d == '1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry contents
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      if (alloc_fire && alloc_sel[j]) begin
        id_q[j]   <= alloc_id;
        info_q[j] <= alloc_info;
      end
      if (alloc_fire && link_sel[j]) begin
        next_q[j] <= alloc_idx;
      end
      if (alloc_fire && alloc_sel[j]) begin
        state_q[j] <= alloc_state;
      end else if (upd_sel[j]) begin
        state_q[j] <= upd_state;
      end
    end
  end

  assign alloc_ready = !full_q;

endmodule
