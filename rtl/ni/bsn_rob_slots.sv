// bsn_rob_slots: slot table of the response reorder buffer.
// Function: free map with the registered offer of the lowest-numbered free slot, capture of the
// slot attributes at allocation (direction, AXI ID, stream, length, last part, local DECERR),
// and the completion state of write slots (done bit and response, from a write response flit
// or from a local decode-error completion).
// A write slot that expires (response timeout) completes with SLVERR once every W beat of its
// part has been taken (wtaken_valid), so its B never precedes the WLAST handshake. A slot gathers
// alloc_bcnt responses (a multicast write: one per destination): each merges its code into the
// slot's (DECERR over SLVERR over OKAY) and counts down; the one that brings the count to zero
// completes the slot. Count and merged code are flops per slot.
// Latency: free_valid and free_slot are registers; an allocation in cycle t removes the slot
// from the offer of cycle t+1, and a free request in cycle t makes the slot offerable from t+1.
// Attributes and completion state are registers, visible the cycle after the event.
// Handshakes: alloc_valid is honoured only while free_valid (alloc_en is the accepted form).
// Implementation: the next offer is searched from registered state only, for both outcomes of
// the cycle: the free map with the frees of this cycle, without and with the offered slot. Each
// is a log-depth first-one search (bsn_arb_prio with priority position 0) and an OR-tree
// encoder; alloc_valid, which comes late from the request path, only selects between the two, so
// the offer of the cycle after an allocation already excludes the allocated slot.
module bsn_rob_slots
  import bsn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned ID_W    = 8,
    parameter int unsigned STREAMS = 16
) (
    // Clock and synchronous reset
    input  logic                                            clk,
    input  logic                                            rst,
    // Free slot offer
    output logic                                            free_valid,
    output logic [$clog2(ENTRIES)-1:0]                      free_slot,
    // Allocation request and its accepted form
    input  logic                                            alloc_valid,
    input  logic                                            alloc_write,
    input  logic [           ID_W-1:0]                      alloc_id,
    input  logic [$clog2(STREAMS)-1:0]                      alloc_stream,
    input  logic [      PKT_LEN_W-1:0]                      alloc_len,
    input  logic                                            alloc_last,
    input  logic                                            alloc_decerr,
    input  logic                                            alloc_slverr,
    input  logic [                4:0]                      alloc_bcnt,
    output logic                                            alloc_en,
    // Write completions: response flit, local decode error
    input  logic                                            wrsp_valid,
    input  logic [$clog2(ENTRIES)-1:0]                      wrsp_slot,
    input  logic [                1:0]                      wrsp_resp,
    input  logic                                            lerr_valid,
    input  logic [$clog2(ENTRIES)-1:0]                      lerr_slot,
    // Every W beat of a write slot's part taken (the part has left the NI)
    input  logic                                            wtaken_valid,
    input  logic [$clog2(ENTRIES)-1:0]                      wtaken_slot,
    // Expiry of this cycle (response timeout; one-hot or zero), and the expired slots (held
    // until the slot's next allocation)
    input  logic [        ENTRIES-1:0]                      expire_oh,
    input  logic [        ENTRIES-1:0]                      slot_exp,
    // Slot frees after retirement (read side and write side, both in one cycle allowed)
    input  logic                                            free_r_valid,
    input  logic [$clog2(ENTRIES)-1:0]                      free_r_slot,
    input  logic                                            free_b_valid,
    input  logic [$clog2(ENTRIES)-1:0]                      free_b_slot,
    // Slot attributes (valid while the slot is busy)
    output logic [        ENTRIES-1:0]                      slot_free,
    output logic [        ENTRIES-1:0]                      slot_write,
    output logic [        ENTRIES-1:0][           ID_W-1:0] slot_id,
    output logic [        ENTRIES-1:0][$clog2(STREAMS)-1:0] slot_stream,
    output logic [        ENTRIES-1:0][      PKT_LEN_W-1:0] slot_len,
    output logic [        ENTRIES-1:0]                      slot_last,
    output logic [        ENTRIES-1:0]                      slot_decerr,
    output logic [        ENTRIES-1:0]                      slot_slverr,
    // Write completion state
    output logic [        ENTRIES-1:0]                      wr_done,
    output logic [        ENTRIES-1:0][                1:0] wr_resp
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);
  localparam int unsigned BcntW = 5;

  logic [ENTRIES-1:0]                free_q;
  logic [ENTRIES-1:0]                free_d;
  logic                              free_valid_q;
  logic [  SlotW-1:0]                free_slot_q;
  logic [ENTRIES-1:0]                offer_oh;
  logic [ENTRIES-1:0]                keep_map;
  logic [ENTRIES-1:0]                take_map;
  logic [ENTRIES-1:0]                keep_first;
  logic [ENTRIES-1:0]                take_first;
  logic [  SlotW-1:0]                keep_idx;
  logic [  SlotW-1:0]                take_idx;
  logic                              free_valid_d;
  logic [  SlotW-1:0]                free_slot_d;
  logic [ENTRIES-1:0]                alloc_oh;
  logic [ENTRIES-1:0]                release_oh;
  logic [ENTRIES-1:0]                write_q;
  logic [ENTRIES-1:0][     ID_W-1:0] id_q;
  logic [ENTRIES-1:0][  StreamW-1:0] stream_q;
  logic [ENTRIES-1:0][PKT_LEN_W-1:0] len_q;
  logic [ENTRIES-1:0]                last_q;
  logic [ENTRIES-1:0]                decerr_q;
  logic [ENTRIES-1:0]                slverr_q;  // local error code SLVERR (refused exclusive)
  logic [ENTRIES-1:0]                done_q;
  logic [ENTRIES-1:0]                done_d;
  logic [ENTRIES-1:0][          1:0] resp_q;
  logic [ENTRIES-1:0][          1:0] resp_d;
  logic [ENTRIES-1:0][    BcntW-1:0] bcnt_q;  // responses still to come (write slots)
  logic [ENTRIES-1:0][    BcntW-1:0] bcnt_d;
  logic [ENTRIES-1:0]                wtaken_q;  // every W beat of the part taken (write slots)
  logic [ENTRIES-1:0]                wtaken_d;
  logic [ENTRIES-1:0]                wtaken_oh;

  assign alloc_en = alloc_valid && free_valid_q;

  // One-hot forms of the slot events. The offered slot and the frees come from registers.
  always_comb begin
    offer_oh              = '0;
    release_oh            = '0;
    offer_oh[free_slot_q] = 1'b1;
    if (free_r_valid) begin
      release_oh[free_r_slot] = 1'b1;
    end
    if (free_b_valid) begin
      release_oh[free_b_slot] = 1'b1;
    end
  end

  assign alloc_oh = offer_oh & {ENTRIES{alloc_en}};

  // Next free map: a slot is never allocated and freed in the same cycle (a busy slot is not on
  // offer), so the order of the two terms does not matter.
  assign free_d   = (free_q & ~alloc_oh) | release_oh;

  // The two candidate next maps: no allocation this cycle, or the offered slot taken. Without
  // free_valid_q the offered slot is not free, so removing it changes nothing.
  assign keep_map = free_q | release_oh;
  assign take_map = (free_q & ~offer_oh) | release_oh;

  bsn_arb_prio #(
      .N(ENTRIES)
  ) u_first_keep (
      .req (keep_map),
      .prio('0),
      .gnt (keep_first)
  );

  bsn_arb_prio #(
      .N(ENTRIES)
  ) u_first_take (
      .req (take_map),
      .prio('0),
      .gnt (take_first)
  );

  // One-hot to index: bit b of the index is the OR of the one-hot bits whose position has b set.
  always_comb begin
    keep_idx = '0;
    take_idx = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      keep_idx = keep_idx | ({SlotW{keep_first[e]}} & SlotW'(e));
      take_idx = take_idx | ({SlotW{take_first[e]}} & SlotW'(e));
    end
  end

  // The late allocation only selects the candidate.
  always_comb begin
    free_valid_d = keep_map != '0;
    free_slot_d  = keep_idx;
    if (alloc_en) begin
      free_valid_d = take_map != '0;
      free_slot_d  = take_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      free_q       <= '1;
      free_valid_q <= 1'b1;
      free_slot_q  <= '0;
    end else begin
      free_q       <= free_d;
      free_valid_q <= free_valid_d;
      free_slot_q  <= free_slot_d;
    end
  end

  // Attributes: written at allocation only (no reset, read only while the slot is busy).
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (alloc_oh[e]) begin
        write_q[e]  <= alloc_write;
        id_q[e]     <= alloc_id;
        stream_q[e] <= alloc_stream;
        len_q[e]    <= alloc_write ? '0 : alloc_len;
        last_q[e]   <= alloc_last;
        decerr_q[e] <= alloc_decerr;
        slverr_q[e] <= alloc_slverr;
      end
    end
  end

  // W beats taken: cleared at allocation, set by the part's wtaken event (at the earliest in the
  // cycle after the allocation: the part enters the write queue with it).
  always_comb begin
    wtaken_oh = '0;
    if (wtaken_valid) begin
      wtaken_oh[wtaken_slot] = 1'b1;
    end
  end

  assign wtaken_d = (wtaken_q & ~alloc_oh) | wtaken_oh;

  always_ff @(posedge clk) begin
    if (rst) begin
      wtaken_q <= '0;
    end else begin
      wtaken_q <= wtaken_d;
    end
  end

  // Write completion: cleared at allocation, set by the last gathered response flit, the local
  // DECERR completion or the expiry (one of them per slot: an expired slot takes no response, and
  // a local DECERR slot does not time out). An expired write completes in its expiry cycle or,
  // while W beats of its part are still to come, in the cycle of its wtaken event; an expired
  // slot stays expired until its next allocation. The merged code starts as EXOKAY, the identity
  // of the merge, so a slot of one response takes that response's code unchanged.
  always_comb begin
    done_d = done_q;
    resp_d = resp_q;
    bcnt_d = bcnt_q;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (alloc_oh[e]) begin
        done_d[e] = 1'b0;
        resp_d[e] = RESP_EXOKAY;
        bcnt_d[e] = alloc_bcnt;
      end else if (wrsp_valid && (wrsp_slot == SlotW'(e))) begin
        done_d[e] = (bcnt_q[e] <= BcntW'(1));
        resp_d[e] = resp_merge(axi_resp_e'(resp_q[e]), axi_resp_e'(wrsp_resp));
        bcnt_d[e] = bcnt_q[e] - BcntW'(bcnt_q[e] != '0);
      end else if (lerr_valid && (lerr_slot == SlotW'(e))) begin
        done_d[e] = 1'b1;
        resp_d[e] = slverr_q[e] ? RESP_SLVERR : RESP_DECERR;
      end else if ((expire_oh[e] || slot_exp[e]) && write_q[e] && (wtaken_q[e] || wtaken_oh[e]))
      begin
        done_d[e] = 1'b1;
        resp_d[e] = RESP_SLVERR;
      end
    end
  end

  always_ff @(posedge clk) begin
    done_q <= done_d;
    resp_q <= resp_d;
    bcnt_q <= bcnt_d;
  end

  assign free_valid  = free_valid_q;
  assign free_slot   = free_slot_q;
  assign slot_free   = free_q;
  assign slot_write  = write_q;
  assign slot_id     = id_q;
  assign slot_stream = stream_q;
  assign slot_len    = len_q;
  assign slot_last   = last_q;
  assign slot_decerr = decerr_q;
  assign slot_slverr = slverr_q;
  assign wr_done     = done_q;
  assign wr_resp     = resp_q;

endmodule
