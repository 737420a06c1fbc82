// bsn_rob_tmo: response timeout and slot generations of the response reorder buffer.
// Function: a prescaler gives a tick every prescale + 1 cycles; per slot a 4-bit counter, cleared
// at allocation, counts ticks while the slot waits for a response part (slot_wait). On the tick
// after the counter has reached bound the slot is due; due slots expire one per cycle, lowest
// first. An expired slot stays expired until its next allocation. Per slot a GEN_W-bit
// generation, incremented (modulo 2**GEN_W) at every allocation; free_gen is the generation that
// the offered slot takes.
// Latency: tick registered; a due flag is set by the tick that finds the counter at bound, the
// lowest due slot is selected in the next cycle and expires (expire_oh) in the cycle after,
// unless it stopped waiting meanwhile. The TIMEOUT event (tmo_valid, tmo_vc) is registered, one
// cycle after the expiry. The timeout is off with en low or bound zero.
// Handshakes: none. At most one allocation and one expiry per cycle.
module bsn_rob_tmo #(
    parameter  int unsigned ENTRIES   = 64,
    localparam int unsigned PRESCAL_W = 16,  // RAS_TO.PRESCALE
    localparam int unsigned BOUND_W   = 4    // RAS_TO.BOUND, also the per-slot counter width
) (
    // Clock and synchronous reset
    input  logic                                clk,
    input  logic                                rst,
    // Settings (noc_clk registers of the register block)
    input  logic                                en,
    input  logic          [      PRESCAL_W-1:0] prescale,
    input  logic          [        BOUND_W-1:0] bound,
    // Allocation of the offered slot, with the request VC of its packet (0 normal, 1 high)
    input  logic                                alloc_en,
    input  logic          [$clog2(ENTRIES)-1:0] alloc_slot,
    input  logic                                alloc_vc,
    // Per slot: busy and still missing a response part (registered state only)
    input  logic          [        ENTRIES-1:0] slot_wait,
    // Generations and expiry state
    output bsn_pkg::gen_t                       free_gen,
    output bsn_pkg::gen_t [        ENTRIES-1:0] slot_gen,
    output logic          [        ENTRIES-1:0] slot_exp,
    output logic          [        ENTRIES-1:0] expire_oh,
    // TIMEOUT event: request VC of the expired slot
    output logic                                tmo_valid,
    output bsn_pkg::vc_t                        tmo_vc
);

  if (ENTRIES < 2) begin : g_bad_entries
    $error("bsn_rob_tmo: ENTRIES must be at least 2");
  end

  logic          [PRESCAL_W-1:0]              pre_q;
  logic                                       tick_q;
  logic                                       on_q;
  logic          [  ENTRIES-1:0]              alloc_oh;
  logic          [  ENTRIES-1:0][BOUND_W-1:0] cnt_q;
  logic          [  ENTRIES-1:0]              due_q;
  logic          [  ENTRIES-1:0]              due_d;
  logic          [  ENTRIES-1:0]              due_first;
  logic          [  ENTRIES-1:0]              sel_q;
  logic          [  ENTRIES-1:0]              exp_q;
  bsn_pkg::gen_t [  ENTRIES-1:0]              gen_q;
  logic          [  ENTRIES-1:0]              vc_q;
  logic                                       tmo_hi_q;

  // Prescaler: tick in the cycle after the count reaches prescale.
  always_ff @(posedge clk) begin
    if (rst) begin
      pre_q  <= '0;
      tick_q <= 1'b0;
      on_q   <= 1'b0;
    end else begin
      pre_q  <= (pre_q >= prescale) ? '0 : pre_q + PRESCAL_W'(1);
      tick_q <= pre_q >= prescale;
      on_q   <= en && (bound != '0);
    end
  end

  always_comb begin
    alloc_oh             = '0;
    alloc_oh[alloc_slot] = alloc_en;
  end

  // Per-slot counter: counts ticks while the slot waits, up to bound. A bound lowered below a
  // count makes the slot due at its next tick (compare, not equality).
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (rst || alloc_oh[e]) begin
        cnt_q[e] <= '0;
      end else if (tick_q && slot_wait[e] && (cnt_q[e] < bound)) begin
        cnt_q[e] <= cnt_q[e] + BOUND_W'(1);
      end
    end
  end

  // Due flags: set by the tick that finds the counter at bound, cleared when selected or when
  // the slot is allocated again. A due slot that stopped waiting is not selected.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      due_d[e] = due_q[e] && !due_first[e];
      if (tick_q && on_q && slot_wait[e] && (cnt_q[e] >= bound)) begin
        due_d[e] = 1'b1;
      end
      if (alloc_oh[e]) begin
        due_d[e] = 1'b0;
      end
    end
  end

  bsn_arb_prio #(
      .N(ENTRIES)
  ) u_first_due (
      .req (due_q & slot_wait),
      .prio('0),
      .gnt (due_first)
  );

  // The selected slot expires in the next cycle if it still waits: a response that completed
  // it in the meantime wins, and no timeout is reported.
  assign expire_oh = sel_q & slot_wait;

  always_ff @(posedge clk) begin
    if (rst) begin
      due_q <= '0;
      sel_q <= '0;
      exp_q <= '0;
    end else begin
      due_q <= due_d;
      sel_q <= due_first;
      exp_q <= (exp_q | expire_oh) & ~alloc_oh;
    end
  end

  // Generation of each slot: the count of its allocations (control state, reset).
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (rst) begin
        gen_q[e] <= '0;
      end else if (alloc_oh[e]) begin
        gen_q[e] <= free_gen;
      end
    end
  end

  // Request VC of each slot, for the event: written at allocation, read only while busy.
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (alloc_oh[e]) begin
        vc_q[e] <= alloc_vc;
      end
    end
  end

  // TIMEOUT event, with the class of the expired slot's request VC.
  bsn_err_event #(
      .INFO_W(1)
  ) u_tmo_event (
      .clk   (clk),
      .rst   (rst),
      .fire  (expire_oh != '0),
      .info  ((expire_oh & vc_q) != '0),
      .valid (tmo_valid),
      .info_q(tmo_hi_q)
  );

  assign free_gen = gen_q[alloc_slot] + bsn_pkg::gen_t'(1);
  assign slot_gen = gen_q;
  assign slot_exp = exp_q;
  assign tmo_vc   = tmo_hi_q ? bsn_pkg::VC_REQ_HIGH : bsn_pkg::VC_REQ_NORMAL;

endmodule
