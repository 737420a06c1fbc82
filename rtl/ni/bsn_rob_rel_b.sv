// bsn_rob_rel_b: B release and write-response merge of the response reorder buffer.
// Function: stage 1 grants, round-robin among the B streams whose head slot is done, one head per
// cycle and removes it from its list. Stage 2 merges the slot's response into the stream's
// accumulator (bsn_pkg::resp_merge, identity EXOKAY) and pushes an entry into a 4-entry B output
// queue: a B entry with the merged response for the part allocated with alloc_last (and the
// accumulator returns to EXOKAY), an internal entry for any other part of a split write.
// Latency: head done in cycle t, granted in t, pushed at the end of t+1, bvalid in t+2. The head
// entry of the queue leaves on the B handshake (B entry) or in its first cycle at the head
// (internal entry); either gives retire_b and the slot free request one cycle later.
// Handshakes: AXI B valid/ready from the queue head, stable until accepted. A credit counter of
// the queue depth, decremented per grant and incremented per entry leaving, guarantees space.
// Hazards: two consecutive parts of one stream are granted in consecutive cycles; stage 2 of the
// first updates the accumulator at the end of the cycle in which stage 2 of the second needs it
// next, so the merge needs no forwarding.
module bsn_rob_rel_b
  import bsn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned ID_W    = 8,
    parameter int unsigned STREAMS = 16
) (
    // Clock and synchronous reset
    input  logic                                            clk,
    input  logic                                            rst,
    // B order lists: head slot of every stream
    input  logic [        STREAMS-1:0][$clog2(ENTRIES)-1:0] bhead,
    input  logic [        STREAMS-1:0]                      bnonempty,
    output logic [        STREAMS-1:0]                      bpop_oh,
    // Per-slot write completion and attributes
    input  logic [        ENTRIES-1:0]                      wr_done,
    input  logic [        ENTRIES-1:0][                1:0] wr_resp,
    input  logic [        ENTRIES-1:0]                      slot_last,
    input  logic [        ENTRIES-1:0][           ID_W-1:0] slot_id,
    // AXI B channel
    output logic [           ID_W-1:0]                      bid,
    output logic [                1:0]                      bresp,
    output logic                                            bvalid,
    input  logic                                            bready,
    // Retirement of a write slot, and the free request of its slot
    output logic                                            retire_valid,
    output logic [$clog2(STREAMS)-1:0]                      retire_stream,
    output logic [$clog2(ENTRIES)-1:0]                      retire_slot
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);

  // B output queue entry.
  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [1:0]         resp;
    logic               is_b;    // 1: B to the AXI port; 0: internal entry of a non-last part
    logic [SlotW-1:0]   slot;
    logic [StreamW-1:0] stream;
  } b_entry_t;

  localparam int unsigned EntryW = $bits(b_entry_t);

  // Stage 1
  logic      [             STREAMS-1:0]      head_done;
  logic                                      credit_ok;
  logic      [             STREAMS-1:0]      req;
  logic      [             STREAMS-1:0]      gnt;
  logic                                      grant;
  logic      [               SlotW-1:0]      grant_slot;
  logic      [             StreamW-1:0]      grant_stream;
  // Stage 2
  logic                                      s2_valid_q;
  logic      [               SlotW-1:0]      s2_slot_q;
  logic      [             StreamW-1:0]      s2_stream_q;
  logic                                      s2_last;
  axi_resp_e                                 s2_merged;
  logic      [             STREAMS-1:0][1:0] acc_q;
  logic      [             STREAMS-1:0][1:0] acc_d;
  // Output queue
  b_entry_t                                  push_entry;
  b_entry_t                                  head_entry;
  logic                                      pop;
  logic                                      q_empty;
  logic                                      q_full;
  logic      [$clog2(QueueDepth+1)-1:0]      q_count;
  logic      [             CreditW-1:0]      credit_q;
  logic      [             CreditW-1:0]      credit_d;
  // Retirement
  logic                                      retire_valid_q;
  logic      [             StreamW-1:0]      retire_stream_q;
  logic      [               SlotW-1:0]      retire_slot_q;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: grant one done head
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      head_done[s] = bnonempty[s] && wr_done[bhead[s]];
    end
  end

  assign credit_ok = credit_q != '0;
  assign req       = head_done & {STREAMS{credit_ok}};

  bsn_arb_rr #(
      .N(STREAMS)
  ) u_arb (
      .clk   (clk),
      .rst   (rst),
      .req   (req),
      .update(1'b1),
      .gnt   (gnt)
  );

  always_comb begin
    grant_slot   = '0;
    grant_stream = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      grant_slot   = grant_slot | ({SlotW{gnt[s]}} & bhead[s]);
      grant_stream = grant_stream | ({StreamW{gnt[s]}} & StreamW'(s));
    end
  end

  assign grant   = gnt != '0;
  assign bpop_oh = gnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= grant;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      s2_slot_q   <= grant_slot;
      s2_stream_q <= grant_stream;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: merge and queue
  // ---------------------------------------------------------------------------------------------
  assign s2_last   = slot_last[s2_slot_q];
  assign s2_merged = resp_merge(axi_resp_e'(acc_q[s2_stream_q]), axi_resp_e'(wr_resp[s2_slot_q]));

  always_comb begin
    acc_d = acc_q;
    if (s2_valid_q) begin
      acc_d[s2_stream_q] = s2_last ? RESP_EXOKAY : s2_merged;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      acc_q <= {STREAMS{RESP_EXOKAY}};
    end else begin
      acc_q <= acc_d;
    end
  end

  always_comb begin
    push_entry.id     = slot_id[s2_slot_q];
    push_entry.resp   = s2_merged;
    push_entry.is_b   = s2_last;
    push_entry.slot   = s2_slot_q;
    push_entry.stream = s2_stream_q;
  end

  // An internal entry leaves at once; a B entry waits for bready.
  assign pop = !q_empty && (!head_entry.is_b || bready);

  bsn_fifo #(
      .WIDTH(EntryW),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (s2_valid_q),
      .push_data(push_entry),
      .full     (q_full),
      .pop      (pop),
      .pop_data (head_entry),
      .empty    (q_empty),
      .count    (q_count)
  );

  always_comb begin
    credit_d = credit_q;
    if (grant && !pop) begin
      credit_d = credit_q - CreditW'(1);
    end else if (pop && !grant) begin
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

  assign bid    = head_entry.id;
  assign bresp  = head_entry.resp;
  assign bvalid = !q_empty && head_entry.is_b;

  // ---------------------------------------------------------------------------------------------
  // Retirement: one entry leaves the queue per cycle at most.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= pop;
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

  // The credit counter bounds the queue, so its full flag and count are not needed.
  logic unused_queue;
  assign unused_queue = ^{q_full, q_count};

endmodule
