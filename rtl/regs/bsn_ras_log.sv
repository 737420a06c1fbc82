// bsn_ras_log: error-protection log in the noc_clk domain. It registers the error events of
// every detecting unit (one source per unit and kind, each with its constant or reported
// location), keeps the first event since the last clear (kind, node, port, VC) and one
// saturating counter per kind, and offers a snapshot of both to the register block whenever
// they change.
// Latency: an event is registered once, then logged and counted in the next cycle; a snapshot is
// offered the cycle after the log changes. When several sources report in one cycle the lowest
// source index is logged (sources are listed in kind order) and every event is counted.
// Handshakes: ev_valid is a one-cycle pulse per event (no backpressure); clear is a one-cycle
// pulse; snap_valid / snap_ready: the snapshot is taken when both are high, and the latest
// state is always sent. Each snapshot carries the clear epoch (a two-bit count of the clears
// applied), so that the register block can drop a snapshot taken before its clear.
module bsn_ras_log
  import bsn_pkg::*;
  import bsn_ras_pkg::*;
#(
    parameter int unsigned NUM_SRC = 16,
    parameter int unsigned COUNT_W = 16
) (
    input  logic                                       clk,
    input  logic                                       rst,
    // Error events: valid, kind and location per source
    input  logic      [      NUM_SRC-1:0]              ev_valid,
    input  ras_kind_e [      NUM_SRC-1:0]              ev_kind,
    input  ras_loc_t  [      NUM_SRC-1:0]              ev_loc,
    // Clear request from the register block (already in this domain)
    input  logic                                       clear,
    // Snapshot toward the register block
    output logic                                       snap_valid,
    input  logic                                       snap_ready,
    output logic                                       snap_log_valid,
    output ras_kind_e                                  snap_kind,
    output ras_loc_t                                   snap_loc,
    output logic      [RAS_NUM_KINDS-1:0][COUNT_W-1:0] snap_count,
    output logic      [              1:0]              snap_epoch
);
  localparam int unsigned POP_W = $clog2(NUM_SRC + 1);

  if (NUM_SRC < 1) begin : g_bad_num_src
    $error("bsn_ras_log: NUM_SRC must be at least 1");
  end
  if (COUNT_W < POP_W) begin : g_bad_count_w
    $error("bsn_ras_log: COUNT_W must hold the number of sources");
  end

  // Registered events (the event ports come from every NI and router of the mesh).
  logic      [      NUM_SRC-1:0]              ev_valid_q;
  ras_kind_e [      NUM_SRC-1:0]              ev_kind_q;
  ras_loc_t  [      NUM_SRC-1:0]              ev_loc_q;
  // Log state
  logic                                       log_valid_q;
  logic                                       log_valid_d;
  ras_kind_e                                  log_kind_q;
  ras_loc_t                                   log_loc_q;
  logic                                       log_capture;
  logic      [RAS_NUM_KINDS-1:0][COUNT_W-1:0] count_q;
  logic      [RAS_NUM_KINDS-1:0][COUNT_W-1:0] count_d;
  logic      [              1:0]              epoch_q;
  logic                                       dirty_q;
  logic                                       dirty_d;
  // Selected event and number of events per kind this cycle
  ras_kind_e                                  first_kind;
  ras_loc_t                                   first_loc;
  logic      [RAS_NUM_KINDS-1:0][  POP_W-1:0] ev_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= ev_valid;
    end
  end

  for (genvar i = 0; i < NUM_SRC; i++) begin : g_ev
    always_ff @(posedge clk) begin
      if (ev_valid[i]) begin
        ev_kind_q[i] <= ev_kind[i];
        ev_loc_q[i]  <= ev_loc[i];
      end
    end
  end

  // Lowest-index event of this cycle.
  always_comb begin
    first_kind = ev_kind_q[0];
    first_loc  = ev_loc_q[0];
    for (int i = NUM_SRC - 1; i >= 0; i--) begin
      if (ev_valid_q[i]) begin
        first_kind = ev_kind_q[i];
        first_loc  = ev_loc_q[i];
      end
    end
  end

  // Events per kind this cycle.
  always_comb begin
    ev_count = '0;
    for (int k = 0; k < RAS_NUM_KINDS; k++) begin
      for (int i = 0; i < NUM_SRC; i++) begin
        ev_count[k] = ev_count[k] + POP_W'(ev_valid_q[i] && (ev_kind_q[i] == ras_kind_e'(k)));
      end
    end
  end

  // A clear and a new event in the same cycle: the new event is the first one after the clear.
  assign log_capture = (|ev_valid_q) && (!log_valid_q || clear);

  always_comb begin
    log_valid_d = log_valid_q;
    if (clear) log_valid_d = 1'b0;
    if (|ev_valid_q) log_valid_d = 1'b1;
  end

  always_comb begin
    for (int k = 0; k < RAS_NUM_KINDS; k++) begin
      logic [COUNT_W:0] sum;
      sum        = (clear ? '0 : {1'b0, count_q[k]}) + (COUNT_W + 1)'(ev_count[k]);
      count_d[k] = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
    end
  end

  always_comb begin
    dirty_d = dirty_q;
    if (snap_valid && snap_ready) dirty_d = 1'b0;
    if (clear || (|ev_valid_q)) dirty_d = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      log_valid_q <= 1'b0;
      count_q     <= '0;
      epoch_q     <= '0;
      dirty_q     <= 1'b0;
    end else begin
      log_valid_q <= log_valid_d;
      count_q     <= count_d;
      epoch_q     <= epoch_q + 2'(clear);
      dirty_q     <= dirty_d;
    end
  end

  always_ff @(posedge clk) begin
    if (log_capture) begin
      log_kind_q <= first_kind;
      log_loc_q  <= first_loc;
    end
  end

  assign snap_valid     = dirty_q;
  assign snap_log_valid = log_valid_q;
  assign snap_kind      = log_valid_q ? log_kind_q : RAS_DATA_W;
  assign snap_loc       = log_valid_q ? log_loc_q : '0;
  assign snap_count     = count_q;
  assign snap_epoch     = epoch_q;

endmodule
