// bsn_cong_mon: congestion monitor of one router output port (passing-time measure).
// Function: per output VC a stamp FIFO of VC_DEPTH timestamps: a flit that takes a credit
// (crd_take, its switch traversal) pushes the router timestamp ts; the return of that VC's credit
// (crd_ret) pops the oldest stamp and forms the interval (ts - stamp) mod 2**CONG_TS_W, saturated
// at 2**CONG_W - 1. The port keeps the last CONG_WINDOW intervals in credit-return order in a
// shift register with an incrementally held sum (new interval in, oldest out, one add). The
// congestion value is (sum >> CONG_WINDOW_LOG2) - cong_base, or zero when the average is not
// larger than the base.
// Latency: credit return in cycle c: interval registered at the end of c, window and sum at the
// end of c+1, congestion value at the end of c+2 (cong_value shows it from c+3). A change of
// cong_base in cycle t shows in cong_value from t+1. A credit returned for a VC with an empty
// stamp FIFO yields no interval.
// Handshakes: at most one crd_ret bit per cycle (one credit per link and cycle); a VC has at most
// VC_DEPTH credits out, so its stamp FIFO never overflows (a take on a full FIFO comes only with
// a return in the same cycle, which pops).
module bsn_cong_mon
  import bsn_pkg::*;
#(
    parameter int unsigned VC_DEPTH = 4
) (
    // Clock and synchronous reset
    input  logic                  clk,
    input  logic                  rst,
    // Free-running timestamp of the router
    input  logic  [CONG_TS_W-1:0] ts,
    // Credit events of this port's output VCs
    input  logic  [  NUM_VCS-1:0] crd_take,   // a flit took a credit of this VC
    input  logic  [  NUM_VCS-1:0] crd_ret,    // a credit of this VC returned (at most one)
    // Congestion base (register block) and the registered congestion value
    input  cong_t                 cong_base,
    output cong_t                 cong_value
);

  localparam int unsigned CountW = $clog2(VC_DEPTH + 1);
  localparam logic [CONG_TS_W-1:0] IntervalMax = CONG_TS_W'((1 << CONG_W) - 1);

  if (CONG_TS_W <= CONG_W) begin : g_bad_ts_w
    $error("bsn_cong_mon: CONG_TS_W must be larger than CONG_W");
  end
  if (CONG_WINDOW != (1 << CONG_WINDOW_LOG2)) begin : g_bad_window
    $error("bsn_cong_mon: CONG_WINDOW must be 2**CONG_WINDOW_LOG2");
  end
  if (CONG_SUM_W < CONG_W + CONG_WINDOW_LOG2) begin : g_bad_sum_w
    $error("bsn_cong_mon: CONG_SUM_W must hold CONG_WINDOW saturated intervals");
  end
  if (VC_DEPTH < 2) begin : g_bad_depth
    $error("bsn_cong_mon: VC_DEPTH must be at least 2");
  end

  // -------------------------------------------------------------------------------------------
  // Stamp FIFOs and interval (stage 1, credit-return cycle)
  // -------------------------------------------------------------------------------------------
  logic  [NUM_VCS-1:0] stamp_empty;
  logic  [NUM_VCS-1:0] stamp_pop;
  cong_t               vc_interval [NUM_VCS];

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    logic [CONG_TS_W-1:0] stamp;
    logic [CONG_TS_W-1:0] elapsed;
    logic                 full;
    logic [   CountW-1:0] count;

    // A return on an empty FIFO (no stamp to pair) is dropped; the bound checker reports it.
    assign stamp_pop[v] = crd_ret[v] && !stamp_empty[v];

    bsn_fifo #(
        .WIDTH(CONG_TS_W),
        .DEPTH(VC_DEPTH)
    ) u_stamp (
        .clk      (clk),
        .rst      (rst),
        .push     (crd_take[v]),
        .push_data(ts),
        .full     (full),
        .pop      (stamp_pop[v]),
        .pop_data (stamp),
        .empty    (stamp_empty[v]),
        .count    (count)
    );

    // Every VC's interval is formed in parallel; the returned VC selects one afterwards.
    assign elapsed        = ts - stamp;
    assign vc_interval[v] = (elapsed > IntervalMax) ? cong_t'(IntervalMax) : cong_t'(elapsed);

    logic unused_stamp;
    assign unused_stamp = ^{full, count};
  end

  logic  interval_valid_d;
  cong_t interval_d;

  always_comb begin
    interval_d = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (stamp_pop[v]) begin
        interval_d = interval_d | vc_interval[v];
      end
    end
  end

  assign interval_valid_d = (stamp_pop != '0);

  logic  interval_valid_q;
  cong_t interval_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      interval_valid_q <= 1'b0;
    end else begin
      interval_valid_q <= interval_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (interval_valid_d) begin
      interval_q <= interval_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Window and incremental sum (stage 2)
  // -------------------------------------------------------------------------------------------
  // window_q[0] is the newest interval, window_q[CONG_WINDOW-1] the one that drops out next.
  cong_t                  window_q[CONG_WINDOW];
  logic  [CONG_SUM_W-1:0] sum_q;
  logic  [CONG_SUM_W-1:0] sum_d;

  assign sum_d = sum_q + CONG_SUM_W'(interval_q) - CONG_SUM_W'(window_q[CONG_WINDOW-1]);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int unsigned i = 0; i < CONG_WINDOW; i++) begin
        window_q[i] <= '0;
      end
      sum_q <= '0;
    end else if (interval_valid_q) begin
      window_q[0] <= interval_q;
      for (int unsigned i = 1; i < CONG_WINDOW; i++) begin
        window_q[i] <= window_q[i-1];
      end
      sum_q <= sum_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Congestion value (stage 3)
  // -------------------------------------------------------------------------------------------
  cong_t average;
  cong_t value_d;
  cong_t value_q;

  assign average = cong_t'(sum_q >> CONG_WINDOW_LOG2);
  assign value_d = (average > cong_base) ? (average - cong_base) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      value_q <= '0;
    end else begin
      value_q <= value_d;
    end
  end

  assign cong_value = value_q;

endmodule
