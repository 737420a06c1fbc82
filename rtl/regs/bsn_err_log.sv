// bsn_err_log: decode-error log in the noc_clk domain. It keeps the first decode error reported
// by any initiator NI since the last clear (address, ID, direction, initiator) and a saturating
// count of all decode errors, and offers a snapshot of both to the register block whenever they
// change.
// Latency: an event is registered once, then logged in the next cycle; a snapshot is offered the
// cycle after the log changes. When several initiators report in one cycle, the lowest initiator
// index is logged and all of them are counted.
// Handshakes: decerr_valid is a one-cycle pulse per error (no backpressure); clear is a one-cycle
// pulse; snap_valid / snap_ready: the snapshot is taken when both are high; the latest log state
// is always sent (a snapshot that could not be sent is replaced by a newer one).
// Each snapshot carries the clear epoch, a two-bit count of the clears applied, so that the
// register block can drop a snapshot taken before its clear was applied, and the multicast flag:
// a multicast error (kinds ERR_KIND_MCAST_*) was reported since the previous snapshot was taken
// (each such event is in exactly one snapshot; it raises IRQ_STATUS.MCAST_ERR).
module bsn_err_log
  import bsn_pkg::*;
#(
    parameter int unsigned NUM_INI = 12,
    parameter int unsigned COUNT_W = 16
) (
    input  logic                        clk,
    input  logic                        rst,
    // Decode-error events from the initiator NIs
    input  logic          [NUM_INI-1:0] decerr_valid,
    input  decerr_event_t [NUM_INI-1:0] decerr_info,
    // Clear request from the register block (already in this domain)
    input  logic                        clear,
    // Snapshot toward the register block
    output logic                        snap_valid,
    input  logic                        snap_ready,
    output logic                        snap_log_valid,
    output decerr_event_t               snap_info,
    output logic          [COUNT_W-1:0] snap_count,
    output logic          [        1:0] snap_epoch,
    output logic                        snap_mcast
);
  localparam int unsigned POP_W = $clog2(NUM_INI + 1);

  if (NUM_INI < 1 || NUM_INI > 16) begin : g_bad_num_ini
    $error("bsn_err_log: NUM_INI %0d outside 1..16", NUM_INI);
  end

  // Registered events (timing: the event ports come from every initiator NI of the mesh).
  logic          [NUM_INI-1:0] ev_valid_q;
  decerr_event_t [NUM_INI-1:0] ev_info_q;

  // Log state.
  logic                        log_valid_q;
  logic                        log_valid_d;
  decerr_event_t               log_info_q;
  logic                        log_capture;
  logic          [COUNT_W-1:0] count_q;
  logic          [COUNT_W-1:0] count_d;
  logic          [        1:0] epoch_q;
  logic                        dirty_q;
  logic                        dirty_d;
  logic                        mcast_q;
  logic                        mcast_d;
  logic                        ev_mcast;

  // Selected event and number of events this cycle.
  decerr_event_t               first_info;
  logic          [  POP_W-1:0] ev_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= decerr_valid;
    end
  end

  for (genvar i = 0; i < NUM_INI; i++) begin : g_ev
    always_ff @(posedge clk) begin
      if (decerr_valid[i]) begin
        ev_info_q[i] <= decerr_info[i];
      end
    end
  end

  // Lowest-index event of this cycle and the event count.
  always_comb begin
    first_info = ev_info_q[0];
    for (int i = NUM_INI - 1; i >= 0; i--) begin
      if (ev_valid_q[i]) first_info = ev_info_q[i];
    end
  end

  always_comb begin
    ev_count = '0;
    for (int i = 0; i < NUM_INI; i++) begin
      ev_count = ev_count + POP_W'(ev_valid_q[i]);
    end
  end

  // A multicast error among the registered events of this cycle.
  always_comb begin
    ev_mcast = 1'b0;
    for (int i = 0; i < NUM_INI; i++) begin
      if (ev_valid_q[i] && ((ev_info_q[i].kind == ERR_KIND_MCAST_RD) ||
                            (ev_info_q[i].kind == ERR_KIND_MCAST_FMT) ||
                            (ev_info_q[i].kind == ERR_KIND_MCAST_EMPTY))) begin
        ev_mcast = 1'b1;
      end
    end
  end

  // The flag goes with the snapshot taken in this cycle; an event of this cycle sets it again.
  always_comb begin
    mcast_d = mcast_q;
    if (snap_valid && snap_ready) mcast_d = 1'b0;
    if (ev_mcast) mcast_d = 1'b1;
  end

  // A clear and a new event in the same cycle: the clear wins for the log contents already
  // held, and the new event is logged as the first one after the clear.
  assign log_capture = (|ev_valid_q) && (!log_valid_q || clear);

  always_comb begin
    log_valid_d = log_valid_q;
    if (clear) log_valid_d = 1'b0;
    if (|ev_valid_q) log_valid_d = 1'b1;
  end

  always_comb begin
    logic [COUNT_W:0] sum;
    sum     = (clear ? '0 : {1'b0, count_q}) + (COUNT_W + 1)'(ev_count);
    count_d = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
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
      mcast_q     <= 1'b0;
    end else begin
      log_valid_q <= log_valid_d;
      count_q     <= count_d;
      epoch_q     <= epoch_q + 2'(clear);
      dirty_q     <= dirty_d;
      mcast_q     <= mcast_d;
    end
  end

  always_ff @(posedge clk) begin
    if (log_capture) begin
      log_info_q <= first_info;
    end
  end

  assign snap_valid     = dirty_q;
  assign snap_log_valid = log_valid_q;
  assign snap_info      = log_valid_q ? log_info_q : '0;
  assign snap_count     = count_q;
  assign snap_epoch     = epoch_q;
  assign snap_mcast     = mcast_q;

endmodule
