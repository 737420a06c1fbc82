// bsn_rob: response reorder buffer of the initiator NI.
// Function: offers one free slot per cycle for each request packet (the slot is the network tag),
// sinks response flits from both response VCs without backpressure, stores R beats in a 1R1W
// RAM of one row per (slot, beat), and releases R beats and B responses per ordering stream in
// allocation order: cut-through for R (the head slot streams beats as they arrive in order, with
// a bypass around the RAM), one RLAST per transaction over split parts, one merged B per split
// write, local DECERR for unmapped reads and writes. Retires each slot when accepted. Response
// timeout (bsn_rob_tmo): a slot that waits too long for a response part expires and completes
// its missing beats or its B with SLVERR; late responses (slot generation, expired slot) and
// packets with a bad header (hdr_bad) are sunk without being written. Data protection: each R
// beat's data parity is compared with its stored dpar before the R output queue, and the queue
// gives the beat's stored poison and mismatch with it (the NI drives RPOISON).
// Latency: response head flit on net_in in cycle t, first beat in t+1: rvalid in t+3 (bypass).
// Credit one cycle after each flit. Write response flit in t: bvalid in t+4. Offer ready again
// one cycle after an allocation. Retire one cycle after the last handshake of the slot.
// Handshakes: AXI R and B valid/ready; bsn_rob_if as its header states; credits on net_in.
// Throughput: one flit in, one R beat out and one B out per cycle, one allocation per cycle.
module bsn_rob
  import bsn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,  // slots; also the number of network tags
    parameter int unsigned FLIT_W = 128,  // also the AXI data width
    parameter int unsigned ID_W = 8,
    parameter int unsigned STREAMS = 16,  // ID-tracker slots per direction
    // Granules (64 bits) of a flit: one data parity and one poison bit each
    localparam int unsigned PAR_N = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input  logic                       clk,
    input  logic                       rst,
    // Slot reservation and retirement toward the request path
           bsn_rob_if.rob              slot,
    // Response flits from the local router
           bsn_link_if.rx              net_in,
    // AXI R channel of the initiator port
    output logic          [  ID_W-1:0] rid,
    output logic          [FLIT_W-1:0] rdata,
    output logic          [       1:0] rresp,
    // Data protection of the R beat per granule: its stored poison, and the mismatch of its data
    // parity against the stored dpar, compared before the R output queue (the NI applies the
    // check enable and drives RPOISON)
    output logic          [ PAR_N-1:0] rpoison_carried,
    output logic          [ PAR_N-1:0] rpar_mismatch,
    output logic                       rlast,
    output logic                       rvalid,
    input  logic                       rready,
    // AXI B channel of the initiator port
    output logic          [  ID_W-1:0] bid,
    output logic          [       1:0] bresp,
    output logic                       bvalid,
    input  logic                       bready,
    // Every slot free (no transaction outstanding), for the fabric drain
    output logic                       all_free,
    // Header check of the head flit on net_in (1: bad header, drop the packet)
    input  logic                       hdr_bad = 1'b0,
    // Response timeout settings: enable, prescaler (tick every prescale + 1 cycles), bound
    input  logic                       to_en = 1'b0,
    input  logic          [      15:0] to_prescale = '0,
    input  logic          [       3:0] to_bound = '0,
    // Error events: TIMEOUT (request VC of the expired slot), LATE (VC of the late response)
    output logic                       tmo_valid,
    output vc_t                        tmo_vc,
    output logic                       late_valid,
    output vc_t                        late_vc
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);
  // RAM word {poison, dpar, RRESP, RDATA}: the data protection bits are stored with the beat.
  localparam int unsigned ProtW = 2 * bsn_ras_pkg::grans(FLIT_W);
  localparam int unsigned RamWidth = ProtW + 2 + FLIT_W;
  // The data RAM is split by the upper slot bits into banks with their own read address, so that
  // one address net does not load every macro: 4 banks from 32 slots, else 2.
  localparam int unsigned RamBanks = (ENTRIES >= 32) ? 4 : 2;
  localparam int unsigned BankW = $clog2(RamBanks);
  localparam int unsigned BankDepth = (ENTRIES / RamBanks) * MAX_PKT_BEATS;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  if ((ENTRIES < 2) || (ENTRIES > (1 << TAG_W)) || ((ENTRIES & (ENTRIES - 1)) != 0))
  begin : g_bad_entries
    $error("bsn_rob: ENTRIES must be a power of two from 2 to 2**TAG_W");
  end
  if ((STREAMS < 2) || (STREAMS > (1 << STREAM_W)) || ((STREAMS & (STREAMS - 1)) != 0))
  begin : g_bad_streams
    $error("bsn_rob: STREAMS must be a power of two from 2 to 2**STREAM_W");
  end
  if (FLIT_W < RSP_HDR_USED_W) begin : g_bad_flit_w
    $error("bsn_rob: FLIT_W must be at least 64");
  end
  if ((slot.ENTRIES != ENTRIES) || (slot.ID_W != ID_W) || (slot.STREAMS != STREAMS) ||
      (net_in.FLIT_W != FLIT_W))
  begin : g_bad_if
    $error("bsn_rob: the slot and link interfaces must have the parameters of the unit");
  end
  if (ID_W < 1) begin : g_bad_id_w
    $error("bsn_rob: ID_W must be at least 1");
  end

  // Ingress
  logic                                     beat_valid;
  logic [     SlotW-1:0]                    beat_slot;
  logic [BEAT_OFS_W-1:0]                    beat_idx;
  logic [    FLIT_W-1:0]                    beat_data;
  logic [           1:0]                    beat_resp;
  logic [     ProtW-1:0]                    beat_prot;
  logic                                     nxt_valid;
  logic [     SlotW-1:0]                    nxt_slot;
  logic [BEAT_OFS_W-1:0]                    nxt_idx;
  logic                                     wrsp_valid;
  logic [     SlotW-1:0]                    wrsp_slot;
  logic [           1:0]                    wrsp_resp;
  // Slot table
  logic                                     alloc_en;
  logic [   ENTRIES-1:0]                    slot_free;
  logic [   ENTRIES-1:0]                    slot_write;
  logic [   ENTRIES-1:0][         ID_W-1:0] slot_id;
  logic [   ENTRIES-1:0][      StreamW-1:0] slot_stream;
  logic [   ENTRIES-1:0][    PKT_LEN_W-1:0] slot_len;
  logic [   ENTRIES-1:0]                    slot_last;
  logic [   ENTRIES-1:0]                    slot_decerr;
  logic [   ENTRIES-1:0]                    slot_slverr;
  logic [   ENTRIES-1:0]                    wr_done;
  logic [   ENTRIES-1:0][              1:0] wr_resp;
  // Beat map
  logic [   ENTRIES-1:0][MAX_PKT_BEATS-1:0] beat_map;
  logic [   ENTRIES-1:0][   BEAT_OFS_W-1:0] rel_beat;
  logic [   ENTRIES-1:0]                    slot_ready;
  logic [   ENTRIES-1:0]                    slot_fill;
  // Response timeout
  logic [   ENTRIES-1:0]                    slot_wait;
  gen_t [   ENTRIES-1:0]                    slot_gen;
  logic [   ENTRIES-1:0]                    slot_exp;
  logic [   ENTRIES-1:0]                    expire_oh;
  logic [   ENTRIES-1:0]                    byp_ready;
  // Order lists
  logic [   STREAMS-1:0][        SlotW-1:0] rhead;
  logic [   STREAMS-1:0][      ENTRIES-1:0] rhead_oh;
  logic [   STREAMS-1:0]                    rnonempty;
  logic [   STREAMS-1:0]                    rpop_oh;
  logic [   STREAMS-1:0][        SlotW-1:0] bhead;
  logic [   STREAMS-1:0][      ENTRIES-1:0] bhead_oh;
  logic [   STREAMS-1:0]                    bnonempty;
  logic [   STREAMS-1:0]                    bpop_oh;
  logic                                     bpush_valid_q;
  logic [   StreamW-1:0]                    bpush_stream_q;
  logic [     SlotW-1:0]                    bpush_slot_q;
  // Release
  logic                                     rel_valid;
  logic [     SlotW-1:0]                    rel_slot;
  logic [   ENTRIES-1:0]                    rel_oh;
  logic [  RamBanks-1:0]                    ram_rd_en;
  logic [  RamBanks-1:0][    BankAddrW-1:0] ram_rd_addr;
  logic [  RamBanks-1:0][     RamWidth-1:0] ram_rd_data;
  logic                                     free_r_valid;
  logic [   StreamW-1:0]                    free_r_stream;
  logic [     SlotW-1:0]                    free_r_slot;
  logic                                     free_b_valid;
  logic [   StreamW-1:0]                    free_b_stream;
  logic [     SlotW-1:0]                    free_b_slot;

  bsn_rob_ingress #(
      .ENTRIES(ENTRIES),
      .FLIT_W (FLIT_W)
  ) u_ingress (
      .clk       (clk),
      .rst       (rst),
      .net_in    (net_in),
      .beat_valid(beat_valid),
      .beat_slot (beat_slot),
      .beat_idx  (beat_idx),
      .beat_data (beat_data),
      .beat_resp (beat_resp),
      .beat_prot (beat_prot),
      .nxt_valid (nxt_valid),
      .nxt_slot  (nxt_slot),
      .nxt_idx   (nxt_idx),
      .wrsp_valid(wrsp_valid),
      .wrsp_slot (wrsp_slot),
      .wrsp_resp (wrsp_resp),
      .hdr_bad   (hdr_bad),
      .slot_gen  (slot_gen),
      .slot_exp  (slot_exp),
      .expire_oh (expire_oh),
      .late_valid(late_valid),
      .late_vc   (late_vc)
  );

  bsn_rob_slots #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) u_slots (
      .clk         (clk),
      .rst         (rst),
      .free_valid  (slot.free_valid),
      .free_slot   (slot.free_slot),
      .alloc_valid (slot.alloc_valid),
      .alloc_write (slot.alloc_write),
      .alloc_id    (slot.alloc_id),
      .alloc_stream(slot.alloc_stream),
      .alloc_len   (slot.alloc_len),
      .alloc_last  (slot.alloc_last),
      .alloc_decerr(slot.alloc_decerr),
      .alloc_slverr(slot.alloc_slverr),
      .alloc_bcnt  (slot.alloc_bcnt),
      .alloc_en    (alloc_en),
      .wrsp_valid  (wrsp_valid),
      .wrsp_slot   (wrsp_slot),
      .wrsp_resp   (wrsp_resp),
      .lerr_valid  (slot.lerr_valid),
      .lerr_slot   (slot.lerr_slot),
      .wtaken_valid(slot.wtaken_valid),
      .wtaken_slot (slot.wtaken_slot),
      .expire_oh   (expire_oh),
      .slot_exp    (slot_exp),
      .free_r_valid(free_r_valid),
      .free_r_slot (free_r_slot),
      .free_b_valid(free_b_valid),
      .free_b_slot (free_b_slot),
      .slot_free   (slot_free),
      .slot_write  (slot_write),
      .slot_id     (slot_id),
      .slot_stream (slot_stream),
      .slot_len    (slot_len),
      .slot_last   (slot_last),
      .slot_decerr (slot_decerr),
      .slot_slverr (slot_slverr),
      .wr_done     (wr_done),
      .wr_resp     (wr_resp)
  );

  bsn_rob_beats #(
      .ENTRIES(ENTRIES)
  ) u_beats (
      .clk            (clk),
      .rst            (rst),
      .alloc_en       (alloc_en),
      .alloc_slot     (slot.free_slot),
      .alloc_rd_decerr(slot.alloc_decerr && !slot.alloc_write),
      .beat_valid     (beat_valid),
      .beat_slot      (beat_slot),
      .beat_idx       (beat_idx),
      .nxt_valid      (nxt_valid),
      .nxt_slot       (nxt_slot),
      .nxt_idx        (nxt_idx),
      .rel_oh         (rel_oh),
      .slot_exp       (slot_exp),
      .expire_oh      (expire_oh),
      .beat_map       (beat_map),
      .rel_beat       (rel_beat),
      .slot_ready     (slot_ready),
      .slot_fill      (slot_fill),
      .byp_ready      (byp_ready)
  );

  bsn_rob_order #(
      .ENTRIES(ENTRIES),
      .STREAMS(STREAMS)
  ) u_order_r (
      .clk        (clk),
      .rst        (rst),
      .push_valid (alloc_en && !slot.alloc_write),
      .push_stream(slot.alloc_stream),
      .push_slot  (slot.free_slot),
      .pop_oh     (rpop_oh),
      .head       (rhead),
      .head_oh    (rhead_oh),
      .nonempty   (rnonempty)
  );

  // Response timeout: a slot waits while it is busy, not answered locally, not expired and
  // still misses a response part (a read beat up to its length, or its write response).
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic [MAX_PKT_BEATS-1:0] beat_need;
      logic                     rd_missing;
      for (int unsigned b = 0; b < MAX_PKT_BEATS; b++) begin
        beat_need[b] = PKT_LEN_W'(b) <= slot_len[e];
      end
      rd_missing = (beat_need & ~beat_map[e]) != '0;
      slot_wait[e] = !slot_free[e] && !slot_decerr[e] && !slot_exp[e] &&
                     (slot_write[e] ? !wr_done[e] : rd_missing);
    end
  end

  bsn_rob_tmo #(
      .ENTRIES(ENTRIES)
  ) u_tmo (
      .clk       (clk),
      .rst       (rst),
      .en        (to_en),
      .prescale  (to_prescale),
      .bound     (to_bound),
      .alloc_en  (alloc_en),
      .alloc_slot(slot.free_slot),
      .alloc_vc  (slot.alloc_vc),
      .slot_wait (slot_wait),
      .free_gen  (slot.free_gen),
      .slot_gen  (slot_gen),
      .slot_exp  (slot_exp),
      .expire_oh (expire_oh),
      .tmo_valid (tmo_valid),
      .tmo_vc    (tmo_vc)
  );

  // The B order list takes its push one cycle after the allocation: the push stream comes late
  // from the request path, and a write slot cannot complete (response flit or local DECERR after
  // its W beats) before the registered push has made it the head or a successor.
  always_ff @(posedge clk) begin
    if (rst) begin
      bpush_valid_q <= 1'b0;
    end else begin
      bpush_valid_q <= alloc_en && slot.alloc_write;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_en && slot.alloc_write) begin
      bpush_stream_q <= slot.alloc_stream;
      bpush_slot_q   <= slot.free_slot;
    end
  end

  bsn_rob_order #(
      .ENTRIES(ENTRIES),
      .STREAMS(STREAMS)
  ) u_order_b (
      .clk        (clk),
      .rst        (rst),
      .push_valid (bpush_valid_q),
      .push_stream(bpush_stream_q),
      .push_slot  (bpush_slot_q),
      .pop_oh     (bpop_oh),
      .head       (bhead),
      .head_oh    (bhead_oh),
      .nonempty   (bnonempty)
  );

  // Data RAM: bank = upper slot bits, row {lower slot bits, beat} holds {RRESP, RDATA}. Every
  // received beat is written in the cycle it leaves the ingress register; it is read at the
  // earliest one cycle later.
  for (genvar b = 0; b < RamBanks; b++) begin : g_bank
    bsn_ram_1r1w #(
        .WIDTH(RamWidth),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk    (clk),
        .wr_en  (beat_valid && (beat_slot[SlotW-1-:BankW] == BankW'(b))),
        .wr_addr({beat_slot[SlotW-BankW-1:0], beat_idx}),
        .wr_data({beat_prot, beat_resp, beat_data}),
        .rd_en  (ram_rd_en[b]),
        .rd_addr(ram_rd_addr[b]),
        .rd_data(ram_rd_data[b])
    );
  end

  bsn_rob_rel_r #(
      .ENTRIES  (ENTRIES),
      .FLIT_W   (FLIT_W),
      .ID_W     (ID_W),
      .STREAMS  (STREAMS),
      .RAM_BANKS(RamBanks)
  ) u_rel_r (
      .clk            (clk),
      .rst            (rst),
      .rhead          (rhead),
      .rhead_oh       (rhead_oh),
      .rnonempty      (rnonempty),
      .rpop_oh        (rpop_oh),
      .slot_ready     (slot_ready),
      .slot_fill      (slot_fill),
      .byp_ready      (byp_ready),
      .rel_beat       (rel_beat),
      .slot_len       (slot_len),
      .slot_last      (slot_last),
      .slot_decerr    (slot_decerr),
      .slot_slverr    (slot_slverr),
      .slot_id        (slot_id),
      .slot_stream    (slot_stream),
      .rel_valid      (rel_valid),
      .rel_slot       (rel_slot),
      .rel_oh         (rel_oh),
      .beat_slot      (beat_slot),
      .beat_idx       (beat_idx),
      .beat_data      (beat_data),
      .beat_resp      (beat_resp),
      .beat_prot      (beat_prot),
      .ram_rd_en      (ram_rd_en),
      .ram_rd_addr    (ram_rd_addr),
      .ram_rd_data    (ram_rd_data),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rpoison_carried(rpoison_carried),
      .rpar_mismatch  (rpar_mismatch),
      .rlast          (rlast),
      .rvalid         (rvalid),
      .rready         (rready),
      .retire_valid   (free_r_valid),
      .retire_stream  (free_r_stream),
      .retire_slot    (free_r_slot)
  );

  bsn_rob_rel_b #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) u_rel_b (
      .clk          (clk),
      .rst          (rst),
      .bhead        (bhead),
      .bnonempty    (bnonempty),
      .bpop_oh      (bpop_oh),
      .wr_done      (wr_done),
      .wr_resp      (wr_resp),
      .slot_last    (slot_last),
      .slot_id      (slot_id),
      .bid          (bid),
      .bresp        (bresp),
      .bvalid       (bvalid),
      .bready       (bready),
      .retire_valid (free_b_valid),
      .retire_stream(free_b_stream),
      .retire_slot  (free_b_slot)
  );

  assign slot.retire_r_valid  = free_r_valid;
  assign slot.retire_r_stream = free_r_stream;
  assign slot.retire_b_valid  = free_b_valid;
  assign slot.retire_b_stream = free_b_stream;

  // The free map, the beat map and the encoded release are observed by the bound checker only;
  // the B release uses the encoded heads.
  logic unused_state;
  assign unused_state = ^{beat_map, rel_valid, rel_slot, bhead_oh};
  assign all_free     = &slot_free;

endmodule
