// bsn_rob_if: slot reservation and retirement between the initiator NI's request path and its
// response reorder buffer (bsn_rob), both on noc_clk.
// Function: the reorder buffer offers one free slot per cycle (free_valid, free_slot); the request
// path takes it with alloc_valid for one request packet, before the packet is injected, so the
// response always has space. The slot index is the packet's network tag. Slots of one ordering
// stream (AXI ID slot of the ID tracker, per direction) are released in allocation order.
// alloc_last marks the last packet of an AXI transaction (RLAST or the one merged B follows it).
// alloc_decerr marks a transaction answered locally with DECERR (with alloc_slverr: SLVERR): a
// read slot completes at once with len+1 such beats; a write slot when lerr_valid names it
// (after its W beats are drained). wtaken_valid names a write slot whose part has taken every W
// beat and left the NI (sent, drained, or every multicast copy sent); an expired write slot
// completes only after it, so no B precedes its write's WLAST handshake. A slot is retired
// (retire_*) when its last beat or B is accepted on AXI (per-stream outstanding counts).
// free_gen is the generation (GEN_W bits) the offered slot takes when allocated (txn.gen; a
// response with another gen is late). alloc_vc is the packet's request VC (0 normal, 1 high),
// reported with a timeout of the slot. alloc_bcnt is the number of B responses that complete a
// write slot (a multicast write's destinations, 1 otherwise; 0 is taken as 1), merged in one B.
// Latency: free_slot is valid in the cycle free_valid is high; an allocation takes effect the next
// cycle. Handshakes: alloc_valid only while free_valid; at most one allocation per cycle.
interface bsn_rob_if #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned ID_W    = 8,
    parameter int unsigned STREAMS = 16
);
  import bsn_pkg::*;

  localparam int unsigned SLOT_W = $clog2(ENTRIES);
  localparam int unsigned STREAM_IDX_W = $clog2(STREAMS);

  // Free slot offer (reorder buffer to request path)
  logic                    free_valid;
  logic [      SLOT_W-1:0] free_slot;
  gen_t                    free_gen;  // generation of the offered slot once allocated
  // Allocation of the offered slot for one request packet (request path to reorder buffer)
  logic                    alloc_valid;
  logic                    alloc_write;  // 1: write (B), 0: read (R beats)
  logic [        ID_W-1:0] alloc_id;  // AXI ID to return
  logic [STREAM_IDX_W-1:0] alloc_stream;  // ordering stream of this direction
  logic [   PKT_LEN_W-1:0] alloc_len;  // beats - 1 of this packet (reads)
  logic                    alloc_last;  // last packet of its AXI transaction
  logic                    alloc_decerr;  // answered locally with DECERR, no network traffic
  logic                    alloc_slverr;  // with alloc_decerr: SLVERR instead of DECERR
  logic                    alloc_vc;  // request VC of the packet: 0 normal, 1 high
  logic [             4:0] alloc_bcnt;  // B responses to gather (write slots)
  // Local completion of a decode-error write after its W beats drained
  logic                    lerr_valid;
  logic [      SLOT_W-1:0] lerr_slot;
  // Every W beat of a write slot's part taken, the part gone from the NI (one slot per cycle)
  logic                    wtaken_valid;
  logic [      SLOT_W-1:0] wtaken_slot;
  // Retirement of a read slot (R) and of a write slot (B); both may happen in one cycle
  logic                    retire_r_valid;
  logic [STREAM_IDX_W-1:0] retire_r_stream;
  logic                    retire_b_valid;
  logic [STREAM_IDX_W-1:0] retire_b_stream;

  modport ni(
      input free_valid,
      input free_slot,
      input free_gen,
      output alloc_valid,
      output alloc_write,
      output alloc_id,
      output alloc_stream,
      output alloc_len,
      output alloc_last,
      output alloc_decerr,
      output alloc_slverr,
      output alloc_vc,
      output alloc_bcnt,
      output lerr_valid,
      output lerr_slot,
      output wtaken_valid,
      output wtaken_slot,
      input retire_r_valid,
      input retire_r_stream,
      input retire_b_valid,
      input retire_b_stream
  );

  modport rob(
      output free_valid,
      output free_slot,
      output free_gen,
      input alloc_valid,
      input alloc_write,
      input alloc_id,
      input alloc_stream,
      input alloc_len,
      input alloc_last,
      input alloc_decerr,
      input alloc_slverr,
      input alloc_vc,
      input alloc_bcnt,
      input lerr_valid,
      input lerr_slot,
      input wtaken_valid,
      input wtaken_slot,
      output retire_r_valid,
      output retire_r_stream,
      output retire_b_valid,
      output retire_b_stream
  );

  modport mon(
      input free_valid,
      input free_slot,
      input free_gen,
      input alloc_valid,
      input alloc_write,
      input alloc_id,
      input alloc_stream,
      input alloc_len,
      input alloc_last,
      input alloc_decerr,
      input alloc_slverr,
      input alloc_vc,
      input alloc_bcnt,
      input lerr_valid,
      input lerr_slot,
      input wtaken_valid,
      input wtaken_slot,
      input retire_r_valid,
      input retire_r_stream,
      input retire_b_valid,
      input retire_b_stream
  );

endinterface
