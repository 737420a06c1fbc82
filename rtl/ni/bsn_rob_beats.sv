// bsn_rob_beats: beat-valid map and per-slot release state of the response reorder buffer.
// Function: one valid bit per (slot, beat) for the R beats written to the data RAM; per slot the
// release beat (index of the next beat to release, 0 at allocation) and a registered ready bit,
// "the beat at the release beat is in the RAM and can be read". A local read DECERR slot gets an
// all-ones row at allocation, so all its beats are ready at once.
// Latency: a beat written in cycle t sets its bit and, if it is the release beat, the ready bit
// for cycle t+1, when the RAM returns it. A release in cycle t advances the release beat and
// gives the ready bit of the following beat in cycle t+1.
// Handshakes: none. At most one allocation, one written beat and one release per cycle.
// Per slot also a registered bypass bit, "the beat in the ingress register is the release beat",
// computed one cycle ahead from the flit entering the ingress register.
// Timeout: from the expiry of a read slot on, every beat it still misses is ready as a fill beat
// (fill bit: the release beat is not in the RAM and is completed locally with SLVERR); no beat
// of the slot arrives after its expiry (the ingress drops them), and it takes no bypass.
// Implementation: the ready and bypass bits are computed per slot from the current row and
// release beat, for both outcomes (released or not this cycle); the release of the slot, which
// comes late from the R arbitration as a one-hot vector, only selects between them.
module bsn_rob_beats
  import bsn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    // Clock and synchronous reset
    input  logic                                          clk,
    input  logic                                          rst,
    // Allocation of a slot (clears its row; all ones for a local read DECERR)
    input  logic                                          alloc_en,
    input  logic [$clog2(ENTRIES)-1:0]                    alloc_slot,
    input  logic                                          alloc_rd_decerr,
    // Beat written to the data RAM this cycle
    input  logic                                          beat_valid,
    input  logic [$clog2(ENTRIES)-1:0]                    beat_slot,
    input  logic [     BEAT_OFS_W-1:0]                    beat_idx,
    // R beat entering the ingress register this cycle (presented in the next cycle)
    input  logic                                          nxt_valid,
    input  logic [$clog2(ENTRIES)-1:0]                    nxt_slot,
    input  logic [     BEAT_OFS_W-1:0]                    nxt_idx,
    // Release of the release beat of one slot this cycle (one-hot or zero)
    input  logic [        ENTRIES-1:0]                    rel_oh,
    // Expiry state (response timeout): expired slots, and the expiry of this cycle
    input  logic [        ENTRIES-1:0]                    slot_exp,
    input  logic [        ENTRIES-1:0]                    expire_oh,
    // Per-slot state
    output logic [        ENTRIES-1:0][MAX_PKT_BEATS-1:0] beat_map,
    output logic [        ENTRIES-1:0][   BEAT_OFS_W-1:0] rel_beat,
    output logic [        ENTRIES-1:0]                    slot_ready,
    output logic [        ENTRIES-1:0]                    slot_fill,
    output logic [        ENTRIES-1:0]                    byp_ready
);

  localparam int unsigned SlotW = $clog2(ENTRIES);

  if (MAX_PKT_BEATS != (1 << BEAT_OFS_W)) begin : g_bad_beats
    $error("bsn_rob_beats: MAX_PKT_BEATS must be 2**BEAT_OFS_W");
  end

  logic [      ENTRIES-1:0][MAX_PKT_BEATS-1:0] map_q;
  logic [      ENTRIES-1:0][MAX_PKT_BEATS-1:0] map_d;
  logic [      ENTRIES-1:0][   BEAT_OFS_W-1:0] rel_q;
  logic [      ENTRIES-1:0][   BEAT_OFS_W-1:0] rel_d;
  logic [      ENTRIES-1:0]                    ready_q;
  logic [      ENTRIES-1:0]                    ready_d;
  logic [      ENTRIES-1:0]                    fill_q;
  logic [      ENTRIES-1:0]                    fill_d;
  logic [      ENTRIES-1:0]                    byp_q;
  logic [      ENTRIES-1:0]                    byp_d;
  logic [MAX_PKT_BEATS-1:0]                    beat_oh;

  always_comb begin
    beat_oh           = '0;
    beat_oh[beat_idx] = 1'b1;
  end

  // Row update: clear (or fill) at allocation, set the written beat.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      map_d[e] = map_q[e];
      if (alloc_en && (alloc_slot == SlotW'(e))) begin
        map_d[e] = {MAX_PKT_BEATS{alloc_rd_decerr}};
      end else if (beat_valid && (beat_slot == SlotW'(e))) begin
        map_d[e] = map_q[e] | beat_oh;
      end
    end
  end

  // Release beat and ready bit. The written beat counts for the ready bit of the next cycle,
  // because the RAM can return it from then on.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic                  hit;
      logic [BEAT_OFS_W-1:0] rel_next;
      logic                  ready_stay;
      logic                  ready_next;
      logic                  nhit;
      logic                  byp_stay;
      logic                  byp_next;
      logic                  exp_now;
      exp_now    = slot_exp[e] || expire_oh[e];
      hit        = beat_valid && (beat_slot == SlotW'(e));
      nhit       = nxt_valid && (nxt_slot == SlotW'(e));
      rel_next   = rel_q[e] + BEAT_OFS_W'(1);
      ready_stay = map_q[e][rel_q[e]] || (hit && (beat_idx == rel_q[e]));
      ready_next = map_q[e][rel_next] || (hit && (beat_idx == rel_next));
      byp_stay   = nhit && (nxt_idx == rel_q[e]);
      byp_next   = nhit && (nxt_idx == rel_next);
      rel_d[e]   = rel_q[e];
      ready_d[e] = ready_stay || exp_now;
      fill_d[e]  = exp_now && !ready_stay;
      byp_d[e]   = byp_stay && !exp_now;
      // No beat of a slot arrives in the cycle of its allocation (the request is injected later).
      if (alloc_en && (alloc_slot == SlotW'(e))) begin
        rel_d[e]   = '0;
        ready_d[e] = alloc_rd_decerr;
        fill_d[e]  = 1'b0;
        byp_d[e]   = 1'b0;
      end else if (rel_oh[e]) begin
        rel_d[e]   = rel_next;
        ready_d[e] = ready_next || exp_now;
        fill_d[e]  = exp_now && !ready_next;
        byp_d[e]   = byp_next && !exp_now;
      end
    end
  end

  // Per-slot state is written at allocation before it is read, so it needs no reset.
  always_ff @(posedge clk) begin
    map_q   <= map_d;
    rel_q   <= rel_d;
    ready_q <= ready_d;
    fill_q  <= fill_d;
  end

  // The bypass bits qualify the ingress register, whose valid bit is reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      byp_q <= '0;
    end else begin
      byp_q <= byp_d;
    end
  end

  assign beat_map   = map_q;
  assign rel_beat   = rel_q;
  assign slot_ready = ready_q;
  assign slot_fill  = fill_q;
  assign byp_ready  = byp_q;

endmodule
