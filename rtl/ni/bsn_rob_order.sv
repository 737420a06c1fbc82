// bsn_rob_order: per-stream order lists of one direction (R or B) of the reorder buffer.
// Function: one linked list of slots per stream, in allocation order, held in flops: a next-slot
// array shared by all streams, and per stream a head, a tail and a non-empty bit. A push appends
// a slot at the tail of its stream; a pop removes the head of one stream. The head of every
// stream is an output, encoded and one-hot (both registered), so the release logic reads it
// without a search or a decoder.
// Latency: a push or pop in cycle t is visible in head and nonempty in cycle t+1.
// Handshakes: at most one push and one pop per cycle; a pop of an empty stream is illegal.
// Hazards: a push into a stream whose only slot is popped in the same cycle makes the pushed
// slot head and tail. The head's next pointer is valid whenever the stream holds two slots or
// more, because the successor was pushed (and the pointer written) in an earlier cycle.
module bsn_rob_order #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned STREAMS = 16
) (
    // Clock and synchronous reset
    input  logic                                            clk,
    input  logic                                            rst,
    // Append a slot at the tail of its stream
    input  logic                                            push_valid,
    input  logic [$clog2(STREAMS)-1:0]                      push_stream,
    input  logic [$clog2(ENTRIES)-1:0]                      push_slot,
    // Remove the head of a stream (one-hot, at most one bit set)
    input  logic [        STREAMS-1:0]                      pop_oh,
    // Head slot and non-empty flag of every stream
    output logic [        STREAMS-1:0][$clog2(ENTRIES)-1:0] head,
    output logic [        STREAMS-1:0][        ENTRIES-1:0] head_oh,
    output logic [        STREAMS-1:0]                      nonempty
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);

  logic [ENTRIES-1:0][  SlotW-1:0] next_q;
  logic [STREAMS-1:0][  SlotW-1:0] head_q;
  logic [STREAMS-1:0][  SlotW-1:0] head_d;
  logic [STREAMS-1:0][ENTRIES-1:0] head_oh_q;
  logic [STREAMS-1:0][ENTRIES-1:0] head_oh_d;
  logic [ENTRIES-1:0]              pop_next_oh;
  logic [ENTRIES-1:0]              push_oh;
  logic [STREAMS-1:0][  SlotW-1:0] tail_q;
  logic [STREAMS-1:0][  SlotW-1:0] tail_d;
  logic [STREAMS-1:0]              nonempty_q;
  logic [STREAMS-1:0]              nonempty_d;
  logic [  SlotW-1:0]              pop_head;
  logic [  SlotW-1:0]              pop_next;
  logic [ENTRIES-1:0]              next_we;

  // The head being popped and its successor: one-hot select, then one ENTRIES:1 selection.
  always_comb begin
    pop_head = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      pop_head = pop_head | ({SlotW{pop_oh[s]}} & head_q[s]);
    end
  end

  assign pop_next = next_q[pop_head];

  // Per stream head, tail and non-empty state.
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic push_s;
      logic only_s;
      push_s        = push_valid && (push_stream == StreamW'(s));
      only_s        = head_q[s] == tail_q[s];
      head_d[s]     = head_q[s];
      tail_d[s]     = tail_q[s];
      nonempty_d[s] = nonempty_q[s];
      if (push_s) begin
        tail_d[s]     = push_slot;
        nonempty_d[s] = 1'b1;
      end
      if (pop_oh[s]) begin
        if (!only_s) begin
          head_d[s] = pop_next;
        end else if (push_s) begin
          head_d[s] = push_slot;
        end else begin
          nonempty_d[s] = 1'b0;
        end
      end else if (push_s && !nonempty_q[s]) begin
        head_d[s] = push_slot;
      end
    end
  end

  // One-hot copy of the next head: the candidates are decoded first (the pushed slot is a
  // register, the successor of the popped head comes from the next array), and the late push and
  // pop only select, as for the encoded head.
  always_comb begin
    pop_next_oh           = '0;
    pop_next_oh[pop_next] = 1'b1;
    push_oh               = '0;
    push_oh[push_slot]    = 1'b1;
  end

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic push_s;
      logic only_s;
      push_s       = push_valid && (push_stream == StreamW'(s));
      only_s       = head_q[s] == tail_q[s];
      head_oh_d[s] = head_oh_q[s];
      if (pop_oh[s]) begin
        if (!only_s) begin
          head_oh_d[s] = pop_next_oh;
        end else if (push_s) begin
          head_oh_d[s] = push_oh;
        end
      end else if (push_s && !nonempty_q[s]) begin
        head_oh_d[s] = push_oh;
      end
    end
  end

  // Next pointer of every current tail, written with the slot that may be appended behind it in
  // this cycle. A tail's next pointer is never followed (a pop of the only slot does not use
  // it), so writing it when nothing is appended is harmless, and when a slot is appended the
  // pointer of its predecessor holds it from the next cycle on; the predecessor is no longer a
  // tail then, so its pointer is not written again. The write enables therefore come from the
  // registered tails alone: the push, which comes late from the request path, is not on them.
  always_comb begin
    next_we = '0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      logic [ENTRIES-1:0] tail_oh;
      tail_oh            = '0;
      tail_oh[tail_q[s]] = nonempty_q[s];
      next_we            = next_we | tail_oh;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      nonempty_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
    end
  end

  // Head and tail are read only while the stream is non-empty; the next array only through a
  // valid head. Neither needs a reset.
  always_ff @(posedge clk) begin
    head_q    <= head_d;
    head_oh_q <= head_oh_d;
    tail_q    <= tail_d;
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (next_we[e]) begin
        next_q[e] <= push_slot;
      end
    end
  end

  assign head     = head_q;
  assign head_oh  = head_oh_q;
  assign nonempty = nonempty_q;

endmodule
