// bsn_rob_rel_r: R release of the response reorder buffer.
// Function: per R stream, the head slot requests when its release beat is in the RAM (slot ready
// bit) or is the beat in the ingress register (bypass). A priority arbiter over the streams keeps
// the priority on a burst until its RLAST beat, then moves it round-robin; a stalled burst loses
// the beat to the next ready stream. The granted beat is read from the RAM or taken from the
// ingress register and enters a 4-entry R output queue that drives the AXI R channel. Data
// protection: each beat's even parity per 64-bit granule is compared with its carried dpar before
// the beat enters the queue, so the queue holds the carried poison and the mismatch (the NI
// applies the check enable at the port).
// Latency: bypass: beat in the ingress register in cycle t, rvalid in t+1. RAM: read issued in t,
// data pushed at the end of t+1, rvalid in t+2. rpoison_carried and rpar_mismatch come with the
// beat. A slot's last beat accepted on R in cycle t gives retire_r and the slot free request in
// cycle t+1.
// Handshakes: AXI R valid/ready from the queue head, stable until accepted. A credit counter of
// the queue depth, decremented per release and incremented per R handshake, guarantees space.
// A fill beat of an expired slot (response timeout) is released like a RAM beat and leaves with
// zero data and SLVERR.
// Hazards: the queue takes one push per cycle, so the bypass is disabled in the cycle after a RAM
// read (whose data is pushed in that cycle); such a beat is read from the RAM later.
module bsn_rob_rel_r
  import bsn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned FLIT_W = 128,
    parameter int unsigned ID_W = 8,
    parameter int unsigned STREAMS = 16,
    parameter int unsigned RAM_BANKS = 4,  // data RAM banks by the upper slot bits; power of two
    localparam int unsigned RowW = $clog2(ENTRIES / RAM_BANKS) + BEAT_OFS_W,  // bank row width
    // Granules (64 bits) of a flit: one data parity and one poison bit each
    localparam int unsigned PAR_N = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input  logic                                            clk,
    input  logic                                            rst,
    // R order lists: head slot of every stream
    input  logic [        STREAMS-1:0][$clog2(ENTRIES)-1:0] rhead,
    input  logic [        STREAMS-1:0][        ENTRIES-1:0] rhead_oh,
    input  logic [        STREAMS-1:0]                      rnonempty,
    output logic [        STREAMS-1:0]                      rpop_oh,
    // Per-slot release state and attributes
    input  logic [        ENTRIES-1:0]                      slot_ready,
    input  logic [        ENTRIES-1:0]                      slot_fill,
    input  logic [        ENTRIES-1:0]                      byp_ready,
    input  logic [        ENTRIES-1:0][     BEAT_OFS_W-1:0] rel_beat,
    input  logic [        ENTRIES-1:0][      PKT_LEN_W-1:0] slot_len,
    input  logic [        ENTRIES-1:0]                      slot_last,
    input  logic [        ENTRIES-1:0]                      slot_decerr,
    input  logic [        ENTRIES-1:0]                      slot_slverr,
    input  logic [        ENTRIES-1:0][           ID_W-1:0] slot_id,
    input  logic [        ENTRIES-1:0][$clog2(STREAMS)-1:0] slot_stream,
    // Release of one beat (to the per-slot release state; rel_oh is one-hot or zero)
    output logic                                            rel_valid,
    output logic [$clog2(ENTRIES)-1:0]                      rel_slot,
    output logic [        ENTRIES-1:0]                      rel_oh,
    // Beat in the ingress register (bypass candidate)
    input  logic [$clog2(ENTRIES)-1:0]                      beat_slot,
    input  logic [     BEAT_OFS_W-1:0]                      beat_idx,
    input  logic [         FLIT_W-1:0]                      beat_data,
    input  logic [                1:0]                      beat_resp,
    input  logic [        2*PAR_N-1:0]                      beat_prot,
    // Data RAM read ports, one per bank: {poison, dpar, RRESP, RDATA}
    output logic [      RAM_BANKS-1:0]                      ram_rd_en,
    output logic [      RAM_BANKS-1:0][           RowW-1:0] ram_rd_addr,
    input  logic [      RAM_BANKS-1:0][ 2*PAR_N+FLIT_W+1:0] ram_rd_data,
    // AXI R channel
    output logic [           ID_W-1:0]                      rid,
    output logic [         FLIT_W-1:0]                      rdata,
    output logic [                1:0]                      rresp,
    // Per granule of the R beat: its carried poison, and its parity mismatch (enable not applied)
    output logic [          PAR_N-1:0]                      rpoison_carried,
    output logic [          PAR_N-1:0]                      rpar_mismatch,
    output logic                                            rlast,
    output logic                                            rvalid,
    input  logic                                            rready,
    // Retirement of a read slot, and the free request of its slot
    output logic                                            retire_valid,
    output logic [$clog2(STREAMS)-1:0]                      retire_stream,
    output logic [$clog2(ENTRIES)-1:0]                      retire_slot
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam int unsigned BankW = $clog2(RAM_BANKS);
  localparam int unsigned BankSlotW = SlotW - BankW;

  if ((RAM_BANKS < 2) || (RAM_BANKS >= ENTRIES) || ((RAM_BANKS & (RAM_BANKS - 1)) != 0))
  begin : g_bad_banks
    $error("bsn_rob_rel_r: RAM_BANKS must be a power of two from 2, below ENTRIES");
  end

  // R output queue entry. The queue holds the result of the data parity check instead of the
  // carried parity: the check runs on the RAM or bypass beat a cycle (or more) before the queue
  // shows it on R, so the XOR tree and the compare lie before the queue's entry registers and
  // RPOISON leaves the NI from the entry selection.
  localparam int unsigned ProtW = 2 * PAR_N;
  localparam int unsigned MaxGrans = bsn_ras_pkg::MAX_GRANS;

  typedef struct packed {
    logic [PAR_N-1:0]   poison;    // carried poison per granule
    logic [PAR_N-1:0]   par_mis;   // parity mismatch per granule against the carried dpar
    logic [FLIT_W-1:0]  data;
    logic [1:0]         resp;
    logic [ID_W-1:0]    id;
    logic               last;      // RLAST
    logic               slot_end;  // last beat of its slot: retire the slot when accepted
    logic [SlotW-1:0]   slot;
    logic [StreamW-1:0] stream;
  } r_entry_t;

  localparam int unsigned EntryW = $bits(r_entry_t);

  // Per-slot and per-stream request terms
  logic     [             ENTRIES-1:0]                           slot_at_end;
  logic     [             STREAMS-1:0]                           head_ready;
  logic     [             STREAMS-1:0]                           head_fill;
  logic     [             STREAMS-1:0]                           head_end;
  logic     [             STREAMS-1:0]                           head_last;
  logic     [             STREAMS-1:0][BEAT_OFS_W-1:0]           head_beat;
  logic     [             STREAMS-1:0]                           head_req;
  logic     [             STREAMS-1:0]                           head_byp;
  logic     [             ENTRIES-1:0]                           slot_head;
  logic                                                          credit_ok;
  logic     [             STREAMS-1:0]                           req;
  logic     [             STREAMS-1:0]                           gnt;
  logic     [             STREAMS-1:0]                           prio_q;
  logic     [             STREAMS-1:0]                           prio_d;
  logic     [             STREAMS-1:0]                           gnt_rotated;
  // Granted beat
  logic                                                          issue;
  logic                                                          issue_ram;
  logic                                                          issue_byp;
  logic                                                          issue_end;
  logic                                                          issue_rlast;
  logic     [               SlotW-1:0]                           issue_slot;
  logic     [          BEAT_OFS_W-1:0]                           issue_beat;
  logic     [             StreamW-1:0]                           issue_stream;
  // RAM read in flight (data returns in the next cycle)
  logic                                                          rd_pending_q;
  logic     [             ENTRIES-1:0]                           rd_oh_q;
  logic     [               SlotW-1:0]                           rd_slot;
  logic     [               BankW-1:0]                           rd_bank_q;
  logic     [           RAM_BANKS-1:0][   STREAMS-1:0]           head_in_bank;
  logic     [           RAM_BANKS-1:0][   STREAMS-1:0][RowW-1:0] bank_cand;
  logic     [                ID_W-1:0]                           rd_id;
  logic                                                          rd_decerr;
  logic                                                          rd_slverr;
  logic                                                          rd_fill_q;
  logic                                                          rd_rlast_q;
  logic                                                          rd_end_q;
  logic     [             StreamW-1:0]                           rd_stream_q;
  // RAM word of the read in flight, and the data parity of the two push candidates
  logic     [              FLIT_W-1:0]                           ram_data;
  logic     [               ProtW-1:0]                           ram_prot;
  logic     [            MaxGrans-1:0]                           ram_par_all;
  logic     [            MaxGrans-1:0]                           byp_par_all;
  // Output queue
  r_entry_t                                                      byp_entry;
  r_entry_t                                                      ram_entry;
  r_entry_t                                                      push_entry;
  r_entry_t                                                      head_entry;
  logic                                                          push;
  logic                                                          pop;
  logic                                                          q_empty;
  logic                                                          q_full;
  logic     [$clog2(QueueDepth+1)-1:0]                           q_count;
  logic     [             CreditW-1:0]                           credit_q;
  logic     [             CreditW-1:0]                           credit_d;
  // Retirement
  logic                                                          retire_valid_q;
  logic     [             StreamW-1:0]                           retire_stream_q;
  logic     [               SlotW-1:0]                           retire_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      slot_at_end[e] = rel_beat[e] == slot_len[e];
    end
  end

  // Head state of each stream: an AND-OR over the registered one-hot head, no decoder. The
  // request is "ready" or "bypass", and the bypass is closed in the cycle after a RAM read,
  // whose data takes the queue's push; that gate is applied per stream, after the AND-OR.
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      head_ready[s] = '0;
      head_fill[s]  = '0;
      head_byp[s]   = '0;
      head_end[s]   = '0;
      head_last[s]  = '0;
      head_beat[s]  = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        head_ready[s] = head_ready[s] | (rhead_oh[s][e] & slot_ready[e]);
        head_fill[s]  = head_fill[s] | (rhead_oh[s][e] & slot_fill[e]);
        head_byp[s]   = head_byp[s] | (rhead_oh[s][e] & byp_ready[e]);
        head_end[s]   = head_end[s] | (rhead_oh[s][e] & slot_at_end[e]);
        head_last[s]  = head_last[s] | (rhead_oh[s][e] & slot_last[e]);
        head_beat[s]  = head_beat[s] | ({BEAT_OFS_W{rhead_oh[s][e]}} & rel_beat[e]);
      end
      head_ready[s] = head_ready[s] && rnonempty[s];
      head_req[s]   = head_ready[s] || (head_byp[s] && rnonempty[s] && !rd_pending_q);
    end
  end

  // Release to the per-slot state: slot e releases when it heads its stream and its stream is
  // the granted one (encoded). The per-slot compare keeps the grant's fanout small, so the grant
  // reaches the RAM read address without a deep buffer tree.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      slot_head[e] = 1'b0;
      for (int unsigned s = 0; s < STREAMS; s++) begin
        slot_head[e] = slot_head[e] | (rhead_oh[s][e] & rnonempty[s]);
      end
      rel_oh[e] = issue && slot_head[e] && (slot_stream[e] == issue_stream);
    end
  end

  assign credit_ok = credit_q != '0;
  assign req       = head_req & {STREAMS{credit_ok}};

  bsn_arb_prio #(
      .N(STREAMS)
  ) u_arb (
      .req (req),
      .prio(prio_q),
      .gnt (gnt)
  );

  // ---------------------------------------------------------------------------------------------
  // Granted beat
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    issue_slot   = '0;
    issue_beat   = '0;
    issue_stream = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      issue_slot   = issue_slot | ({SlotW{gnt[s]}} & rhead[s]);
      issue_beat   = issue_beat | ({BEAT_OFS_W{gnt[s]}} & head_beat[s]);
      issue_stream = issue_stream | ({StreamW{gnt[s]}} & StreamW'(s));
    end
  end

  assign issue       = gnt != '0;
  // A beat already in the RAM is never also the ingress beat, so the two are exclusive.
  assign issue_ram   = (gnt & head_ready) != '0;
  assign issue_byp   = issue && !issue_ram;
  assign issue_end   = (gnt & head_end) != '0;
  assign issue_rlast = (gnt & head_end & head_last) != '0;

  assign rel_valid   = issue;
  assign rel_slot    = issue_slot;
  assign rpop_oh     = gnt & head_end;

  // RAM read ports: each bank's address is its own AND-OR of the grant over the heads that lie
  // in that bank, so each address net loads only that bank's macros (the address nets are the
  // heaviest loads of the release decision). The candidates come from registers.
  always_comb begin
    for (int unsigned b = 0; b < RAM_BANKS; b++) begin
      ram_rd_en[b]   = 1'b0;
      ram_rd_addr[b] = '0;
      for (int unsigned s = 0; s < STREAMS; s++) begin
        head_in_bank[b][s] = rhead[s][SlotW-1-:BankW] == BankW'(b);
        bank_cand[b][s]    = {RowW{head_in_bank[b][s]}} & {rhead[s][BankSlotW-1:0], head_beat[s]};
        ram_rd_en[b]       = ram_rd_en[b] | (gnt[s] & head_ready[s] & head_in_bank[b][s]);
        ram_rd_addr[b]     = ram_rd_addr[b] | ({RowW{gnt[s]}} & bank_cand[b][s]);
      end
    end
  end

  // Priority stays on a burst until its RLAST beat, then moves past the granted stream.
  if (STREAMS == 1) begin : g_rotate_one
    assign gnt_rotated = gnt;
  end else begin : g_rotate
    assign gnt_rotated = {gnt[STREAMS-2:0], gnt[STREAMS-1]};
  end

  always_comb begin
    prio_d = prio_q;
    if (issue) begin
      prio_d = issue_rlast ? gnt_rotated : gnt;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      prio_q       <= STREAMS'(1);
      rd_pending_q <= 1'b0;
    end else begin
      prio_q       <= prio_d;
      rd_pending_q <= issue_ram;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_ram) begin
      rd_oh_q     <= rel_oh;
      rd_fill_q   <= (gnt & head_fill) != '0;
      rd_bank_q   <= issue_slot[SlotW-1-:BankW];
      rd_rlast_q  <= issue_rlast;
      rd_end_q    <= issue_end;
      rd_stream_q <= issue_stream;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------------------------
  // Data parity check of each push candidate, before the queue: the even parity of every granule
  // against the carried dpar (prot = {poison, dpar}). The XOR trees run on the ingress register
  // and on the RAM word of the read bank, beside the push selection.
  assign byp_par_all = bsn_ras_pkg::gran_parity(bsn_ras_pkg::MAX_DATA_W'(beat_data));
  assign ram_data    = ram_rd_data[rd_bank_q][FLIT_W-1:0];
  assign ram_prot    = ram_rd_data[rd_bank_q][FLIT_W+2+:ProtW];
  assign ram_par_all = bsn_ras_pkg::gran_parity(bsn_ras_pkg::MAX_DATA_W'(ram_data));

  // Bypass entry: everything from the ingress register and the slot attributes of its slot, so
  // that the late grant only enables the push.
  always_comb begin
    byp_entry.data     = beat_data;
    byp_entry.resp     = beat_resp;
    byp_entry.poison   = beat_prot[ProtW-1-:PAR_N];
    byp_entry.par_mis  = byp_par_all[PAR_N-1:0] ^ beat_prot[PAR_N-1:0];
    byp_entry.id       = slot_id[beat_slot];
    byp_entry.slot_end = beat_idx == slot_len[beat_slot];
    byp_entry.last     = byp_entry.slot_end && slot_last[beat_slot];
    byp_entry.slot     = beat_slot;
    byp_entry.stream   = slot_stream[beat_slot];
  end

  // Slot of the RAM read in flight: registered one-hot (from the release vector, not from the
  // RAM address), encoded and used as selects after the register.
  always_comb begin
    rd_slot   = '0;
    rd_id     = '0;
    rd_decerr = 1'b0;
    rd_slverr = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      rd_slot   = rd_slot | ({SlotW{rd_oh_q[e]}} & SlotW'(e));
      rd_id     = rd_id | ({ID_W{rd_oh_q[e]}} & slot_id[e]);
      rd_decerr = rd_decerr | (rd_oh_q[e] & slot_decerr[e]);
      rd_slverr = rd_slverr | (rd_oh_q[e] & slot_slverr[e]);
    end
  end

  // RAM entry: a local error slot returns zero data with DECERR (SLVERR for a refused
  // exclusive) instead of the RAM word, a fill beat of an expired slot zero data with SLVERR;
  // both with zero poison and no mismatch (zero data has zero parity, as the zero dpar says).
  always_comb begin
    ram_entry.data     = ram_data;
    ram_entry.resp     = ram_rd_data[rd_bank_q][FLIT_W+:2];
    ram_entry.poison   = ram_prot[ProtW-1-:PAR_N];
    ram_entry.par_mis  = ram_par_all[PAR_N-1:0] ^ ram_prot[PAR_N-1:0];
    ram_entry.id       = rd_id;
    ram_entry.last     = rd_rlast_q;
    ram_entry.slot_end = rd_end_q;
    ram_entry.slot     = rd_slot;
    ram_entry.stream   = rd_stream_q;
    if (rd_decerr || rd_fill_q) begin
      ram_entry.data    = '0;
      ram_entry.resp    = (rd_slverr || rd_fill_q) ? RESP_SLVERR : RESP_DECERR;
      ram_entry.poison  = '0;
      ram_entry.par_mis = '0;
    end
  end

  assign push       = rd_pending_q || issue_byp;
  assign push_entry = rd_pending_q ? ram_entry : byp_entry;
  assign pop        = !q_empty && rready;

  bsn_fifo #(
      .WIDTH(EntryW),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (push),
      .push_data(push_entry),
      .full     (q_full),
      .pop      (pop),
      .pop_data (head_entry),
      .empty    (q_empty),
      .count    (q_count)
  );

  // Queue space: one credit per entry, taken at the release decision, returned at the handshake.
  always_comb begin
    credit_d = credit_q;
    if (issue && !pop) begin
      credit_d = credit_q - CreditW'(1);
    end else if (pop && !issue) begin
      credit_d = credit_q + CreditW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      credit_q <= CreditW'(QueueDepth);
    end else begin
      credit_q <= credit_d;
    end
  end

  assign rid             = head_entry.id;
  assign rdata           = head_entry.data;
  assign rresp           = head_entry.resp;
  assign rpoison_carried = head_entry.poison;
  assign rpar_mismatch   = head_entry.par_mis;
  // RLAST is a control output: gated with rvalid so that it is known from reset on (the queue
  // entries carry no reset). The entry is selected by flops, so the gate ends the path.
  assign rlast           = head_entry.last && !q_empty;
  assign rvalid          = !q_empty;

  // ---------------------------------------------------------------------------------------------
  // Retirement: the slot's last beat was accepted.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= pop && head_entry.slot_end;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      retire_stream_q <= head_entry.stream;
      retire_slot_q   <= head_entry.slot;
    end
  end

  assign retire_valid  = retire_valid_q;
  assign retire_stream = retire_stream_q;
  assign retire_slot   = retire_slot_q;

  // The credit counter bounds the queue, so its full flag and count are not needed; granules
  // above FLIT_W do not exist.
  logic unused_queue;
  assign unused_queue = ^{q_full, q_count, byp_par_all, ram_par_all};

endmodule
