// bsn_ras_regs: the register block's part for error protection (offsets 0x500-0x5ff).
// Function: RAS_CTRL, RAS_TO and RAS_INJ in apb_clk, sent to noc_clk as one handshake bundle
// (latest value wins; an ARM write and a log clear travel as one-shot bits of the bundle and are
// applied once); the error log (bsn_ras_log) in noc_clk, whose snapshots return through a second
// handshake bundle to RAS_LOG and the RAS_CNT_* counters; RAS_INJ.DONE, a noc_clk level set by
// the injecting NI and cleared by ARM, through a two-flop synchronizer. The interrupt events
// fire when an accepted snapshot shows a counter of their class that changed.
// Latency: zero-wait APB (hit and read data combinational on the offset), except a RAS_LOG
// clear, held by clear_busy until it is applied in noc_clk and acknowledged; settings reach
// noc_clk after one handshake, a few cycles of each clock; an event reaches RAS_LOG about six
// cycles of each clock after its unit reports it.
// Handshakes: access phase decoded by the register block; events in noc_clk are one-cycle
// pulses; irq events in apb_clk are one-cycle pulses.
module bsn_ras_regs
  import bsn_pkg::*;
  import bsn_ras_pkg::*;
  import bsn_regs_pkg::*;
#(
    parameter int unsigned NUM_SRC = 16
) (
    // apb_clk domain: clock, synchronous reset and the decoded access phase
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    access,
    input  logic                    write,
    input  logic      [       11:0] ofs,
    input  logic      [       31:0] wdata,
    input  logic      [       31:0] wmask,          // strobes as bits
    output logic                    hit,
    output logic      [       31:0] rdata,          // zero when not hit
    // apb_clk domain: interrupt events (one-cycle pulses)
    output logic                    dpar_event,
    output logic                    hpar_event,
    output logic                    timeout_event,
    output logic                    late_event,
    // noc_clk domain: clock, reset, error events, settings toward the units
    input  logic                    noc_clk,
    input  logic                    noc_rst,
    input  logic      [NUM_SRC-1:0] ev_valid,
    input  ras_kind_e [NUM_SRC-1:0] ev_kind,
    input  ras_loc_t  [NUM_SRC-1:0] ev_loc,
    output logic                    dpar_en,
    output logic                    hpar_en,
    output logic                    to_en,
    output logic      [       15:0] to_prescale,
    output logic      [        3:0] to_bound,
    output node_id_t                inj_node,
    output logic      [        1:0] inj_kind,
    output logic                    inj_gran,
    output logic                    inj_arm,        // one-cycle pulse
    input  logic                    inj_done,       // one-cycle pulse
    // apb_clk domain: a RAS_LOG clear not yet applied and acknowledged (hold PREADY low)
    output logic                    clear_busy
);
  localparam int unsigned COUNT_W = RAS_CNT_DATA_W_COUNT_W;
  // Settings bundle: {clear, arm, DPAR_EN, HPAR_EN, TO_EN, PRESCALE, BOUND, NODE, KIND, GRAN}
  localparam int unsigned SET_W = 3 + RAS_TO_PRESCALE_W + RAS_TO_BOUND_W + RAS_INJ_NODE_W +
      RAS_INJ_KIND_W + RAS_INJ_GRAN_W;
  localparam int unsigned CTRL_W = 2 + SET_W;
  localparam int unsigned SNAP_W = 2 + 1 + $bits(
      ras_kind_e
  ) + $bits(
      ras_loc_t
  ) + RAS_NUM_KINDS * COUNT_W;

  if ($bits(
          node_id_t
      ) != RAS_LOG_NODE_W || $bits(
          node_id_t
      ) != RAS_INJ_NODE_W || $bits(
          ras_kind_e
      ) != RAS_LOG_KIND_W || $bits(
          port_e
      ) != RAS_LOG_PORT_W || $bits(
          vc_t
      ) != RAS_LOG_VC_W) begin : g_bad_fields
    $error("bsn_ras_regs: a register field does not match its definition");
  end

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: settings registers
  // ---------------------------------------------------------------------------------------------
  logic                     ofs_ctrl;
  logic                     ofs_to;
  logic                     ofs_log;
  logic                     ofs_inj;
  logic [RAS_NUM_KINDS-1:0] ofs_cnt;
  logic [             31:0] ctrl_q;
  logic [             31:0] to_q;
  logic [             31:0] inj_q;  // NODE, KIND, GRAN only
  logic [             31:0] ctrl_mask;
  logic [             31:0] to_mask;
  logic [             31:0] inj_mask;
  logic                     wr_ctrl;
  logic                     wr_to;
  logic                     wr_inj;
  logic                     wr_arm;
  logic                     wr_clear;
  logic                     send_pending_q;
  logic                     arm_pending_q;
  logic                     clear_pending_q;
  logic                     clear_sent_q;  // the bundle carrying a clear is in its handshake
  logic [              1:0] epoch_q;
  logic                     ctrl_src_valid;
  logic                     ctrl_src_ready;
  logic [       CTRL_W-1:0] ctrl_src_data;

  localparam logic [11:0] RegCnt[RAS_NUM_KINDS] = '{
      REG_RAS_CNT_DATA_W,
      REG_RAS_CNT_DATA_R,
      REG_RAS_CNT_HDR_RTR,
      REG_RAS_CNT_HDR_TGT,
      REG_RAS_CNT_HDR_INI,
      REG_RAS_CNT_TIMEOUT,
      REG_RAS_CNT_LATE
  };

  assign ofs_ctrl = (ofs == REG_RAS_CTRL);
  assign ofs_to   = (ofs == REG_RAS_TO);
  assign ofs_log  = (ofs == REG_RAS_LOG);
  assign ofs_inj  = (ofs == REG_RAS_INJ);
  for (genvar k = 0; k < RAS_NUM_KINDS; k++) begin : g_ofs_cnt
    assign ofs_cnt[k] = (ofs == RegCnt[k]);
  end
  assign hit = ofs_ctrl || ofs_to || ofs_log || ofs_inj || (|ofs_cnt);

  // Writable bits of each register.
  assign ctrl_mask = (32'(1) << RAS_CTRL_DPAR_EN_LSB) | (32'(1) << RAS_CTRL_HPAR_EN_LSB) |
      (32'(1) << RAS_CTRL_TO_EN_LSB);
  assign to_mask = (((32'(1) << RAS_TO_PRESCALE_W) - 1) << RAS_TO_PRESCALE_LSB) |
      (((32'(1) << RAS_TO_BOUND_W) - 1) << RAS_TO_BOUND_LSB);
  assign inj_mask = (((32'(1) << RAS_INJ_NODE_W) - 1) << RAS_INJ_NODE_LSB) |
      (((32'(1) << RAS_INJ_KIND_W) - 1) << RAS_INJ_KIND_LSB) |
      (((32'(1) << RAS_INJ_GRAN_W) - 1) << RAS_INJ_GRAN_LSB);

  assign wr_ctrl = access && write && ofs_ctrl;
  assign wr_to = access && write && ofs_to;
  assign wr_inj = access && write && ofs_inj;
  assign wr_arm = wr_inj && wmask[RAS_INJ_ARM_LSB] && wdata[RAS_INJ_ARM_LSB];
  assign wr_clear = access && write && ofs_log && wmask[RAS_LOG_VALID_LSB] &&
      wdata[RAS_LOG_VALID_LSB];

  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_q <= (32'(RAS_CTRL_DPAR_EN_RESET) << RAS_CTRL_DPAR_EN_LSB) |
          (32'(RAS_CTRL_HPAR_EN_RESET) << RAS_CTRL_HPAR_EN_LSB) |
          (32'(RAS_CTRL_TO_EN_RESET) << RAS_CTRL_TO_EN_LSB);
      to_q <= (32'(RAS_TO_PRESCALE_RESET) << RAS_TO_PRESCALE_LSB) |
          (32'(RAS_TO_BOUND_RESET) << RAS_TO_BOUND_LSB);
      inj_q <= '0;
    end else begin
      if (wr_ctrl) ctrl_q <= (ctrl_q & ~(wmask & ctrl_mask)) | (wdata & wmask & ctrl_mask);
      if (wr_to) to_q <= (to_q & ~(wmask & to_mask)) | (wdata & wmask & to_mask);
      if (wr_inj) inj_q <= (inj_q & ~(wmask & inj_mask)) | (wdata & wmask & inj_mask);
    end
  end

  // Settings bundle toward noc_clk: any settings write, ARM or clear marks it pending; it is sent
  // as soon as the synchronizer is free, with the latest values.
  always_ff @(posedge clk) begin
    if (rst) begin
      send_pending_q  <= 1'b1;  // the reset values are sent once after reset
      arm_pending_q   <= 1'b0;
      clear_pending_q <= 1'b0;
      clear_sent_q    <= 1'b0;
      epoch_q         <= '0;
    end else begin
      if (ctrl_src_valid && ctrl_src_ready) begin
        send_pending_q  <= 1'b0;
        arm_pending_q   <= 1'b0;
        clear_pending_q <= 1'b0;
        clear_sent_q    <= clear_pending_q;
        if (clear_pending_q) epoch_q <= epoch_q + 2'd1;
      end else if (ctrl_src_ready) begin
        clear_sent_q <= 1'b0;
      end
      if (wr_ctrl || wr_to || wr_inj || wr_clear) send_pending_q <= 1'b1;
      if (wr_arm) arm_pending_q <= 1'b1;
      if (wr_clear) clear_pending_q <= 1'b1;
    end
  end

  // The log applies the clear one noc_clk cycle after the bundle is captured, before the
  // acknowledge rises; the source is ready again once the acknowledge has returned low.
  assign clear_busy = wr_clear || clear_pending_q || (clear_sent_q && !ctrl_src_ready);

  assign ctrl_src_valid = send_pending_q;
  assign ctrl_src_data = {
    clear_pending_q,
    arm_pending_q,
    ctrl_q[RAS_CTRL_DPAR_EN_LSB],
    ctrl_q[RAS_CTRL_HPAR_EN_LSB],
    ctrl_q[RAS_CTRL_TO_EN_LSB],
    to_q[RAS_TO_PRESCALE_LSB+:RAS_TO_PRESCALE_W],
    to_q[RAS_TO_BOUND_LSB+:RAS_TO_BOUND_W],
    inj_q[RAS_INJ_NODE_LSB+:RAS_INJ_NODE_W],
    inj_q[RAS_INJ_KIND_LSB+:RAS_INJ_KIND_W],
    inj_q[RAS_INJ_GRAN_LSB+:RAS_INJ_GRAN_W]
  };

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  logic              ctrl_dst_valid;
  logic [CTRL_W-1:0] ctrl_dst_data;
  logic              snap_src_valid;
  logic              snap_src_ready;
  logic [SNAP_W-1:0] snap_src_data;
  logic              snap_dst_valid;
  logic [SNAP_W-1:0] snap_dst_data;
  logic              done_noc_q;
  logic              done_apb;
  // DONE is hidden from an ARM write until the bundle with the ARM has reached noc_clk (the
  // handshake is complete when the source is ready again) and the cleared level has crossed
  // back (DoneHide cycles), so a read never shows the DONE of the previous injection.
  localparam int unsigned DoneHide = 3;
  logic       arm_in_flight_q;
  logic [1:0] hide_cnt_q;
  logic       done_hidden;

  bsn_hs_sync #(
      .WIDTH(CTRL_W)
  ) u_ctrl_sync (
      .src_clk  (clk),
      .src_rst  (rst),
      .src_valid(ctrl_src_valid),
      .src_ready(ctrl_src_ready),
      .src_data (ctrl_src_data),
      .dst_clk  (noc_clk),
      .dst_rst  (noc_rst),
      .dst_valid(ctrl_dst_valid),
      .dst_data (ctrl_dst_data)
  );

  bsn_hs_sync #(
      .WIDTH(SNAP_W)
  ) u_snap_sync (
      .src_clk  (noc_clk),
      .src_rst  (noc_rst),
      .src_valid(snap_src_valid),
      .src_ready(snap_src_ready),
      .src_data (snap_src_data),
      .dst_clk  (clk),
      .dst_rst  (rst),
      .dst_valid(snap_dst_valid),
      .dst_data (snap_dst_data)
  );

  bsn_sync_2ff #(
      .WIDTH(1)
  ) u_done_sync (
      .clk(clk),
      .rst(rst),
      .d  (done_noc_q),
      .q  (done_apb)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      arm_in_flight_q <= 1'b0;
      hide_cnt_q      <= '0;
    end else begin
      if (ctrl_src_valid && ctrl_src_ready && arm_pending_q) begin
        arm_in_flight_q <= 1'b1;
      end else if (arm_in_flight_q && ctrl_src_ready) begin
        arm_in_flight_q <= 1'b0;
      end
      if (wr_arm || arm_pending_q || arm_in_flight_q) begin
        hide_cnt_q <= 2'(DoneHide);
      end else if (hide_cnt_q != '0) begin
        hide_cnt_q <= hide_cnt_q - 2'd1;
      end
    end
  end

  assign done_hidden = wr_arm || arm_pending_q || arm_in_flight_q || (hide_cnt_q != '0);

  // ---------------------------------------------------------------------------------------------
  // noc_clk domain: settings, injection state, error log
  // ---------------------------------------------------------------------------------------------
  logic [SET_W-1:0] set_q;
  logic             noc_clear;
  logic             noc_arm;
  logic             arm_q;

  assign noc_clear = ctrl_dst_valid && ctrl_dst_data[CTRL_W-1];
  assign noc_arm   = ctrl_dst_valid && ctrl_dst_data[CTRL_W-2];

  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      set_q <= {
        RAS_CTRL_DPAR_EN_RESET,
        RAS_CTRL_HPAR_EN_RESET,
        RAS_CTRL_TO_EN_RESET,
        RAS_TO_PRESCALE_RESET,
        RAS_TO_BOUND_RESET,
        RAS_INJ_NODE_RESET,
        RAS_INJ_KIND_RESET,
        RAS_INJ_GRAN_RESET
      };
      done_noc_q <= 1'b0;
      arm_q <= 1'b0;
    end else begin
      arm_q <= noc_arm;
      if (ctrl_dst_valid) set_q <= ctrl_dst_data[SET_W-1:0];
      if (noc_arm) begin
        done_noc_q <= 1'b0;
      end else if (inj_done) begin
        done_noc_q <= 1'b1;
      end
    end
  end

  assign {dpar_en, hpar_en, to_en, to_prescale, to_bound, inj_node, inj_kind, inj_gran} = set_q;
  // The ARM pulse leaves one cycle after its bundle arrives, with the NODE, KIND and GRAN that
  // the same bundle carried (set_q takes them at the end of the arrival cycle).
  assign inj_arm                                                                        = arm_q;

  logic                                       snap_log_valid;
  ras_kind_e                                  snap_kind;
  ras_loc_t                                   snap_loc;
  logic      [RAS_NUM_KINDS-1:0][COUNT_W-1:0] snap_count;
  logic      [              1:0]              snap_epoch;

  bsn_ras_log #(
      .NUM_SRC(NUM_SRC),
      .COUNT_W(COUNT_W)
  ) u_log (
      .clk           (noc_clk),
      .rst           (noc_rst),
      .ev_valid      (ev_valid),
      .ev_kind       (ev_kind),
      .ev_loc        (ev_loc),
      .clear         (noc_clear),
      .snap_valid    (snap_src_valid),
      .snap_ready    (snap_src_ready),
      .snap_log_valid(snap_log_valid),
      .snap_kind     (snap_kind),
      .snap_loc      (snap_loc),
      .snap_count    (snap_count),
      .snap_epoch    (snap_epoch)
  );

  assign snap_src_data = {snap_epoch, snap_log_valid, snap_kind, snap_loc, snap_count};

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: visible log, counters and interrupt events
  // ---------------------------------------------------------------------------------------------
  logic      [              1:0]              in_epoch;
  logic                                       in_log_valid;
  ras_kind_e                                  in_kind;
  ras_loc_t                                   in_loc;
  logic      [RAS_NUM_KINDS-1:0][COUNT_W-1:0] in_count;
  logic                                       snap_accept;
  logic                                       log_valid_q;
  ras_kind_e                                  log_kind_q;
  ras_loc_t                                   log_loc_q;
  logic      [RAS_NUM_KINDS-1:0][COUNT_W-1:0] count_q;
  logic      [RAS_NUM_KINDS-1:0]              count_change;

  assign {in_epoch, in_log_valid, in_kind, in_loc, in_count} = snap_dst_data;
  // A snapshot taken before the last clear reached noc_clk carries an older epoch, and every
  // snapshot while a clear waits to be sent predates it: both are dropped.
  assign snap_accept = snap_dst_valid && !clear_pending_q && (in_epoch == epoch_q);

  for (genvar k = 0; k < RAS_NUM_KINDS; k++) begin : g_change
    assign count_change[k] = snap_accept && (in_count[k] != count_q[k]);
  end

  assign dpar_event = count_change[RAS_DATA_W] || count_change[RAS_DATA_R];
  assign hpar_event    = count_change[RAS_HDR_RTR] || count_change[RAS_HDR_TGT] ||
      count_change[RAS_HDR_INI];
  assign timeout_event = count_change[RAS_TIMEOUT];
  assign late_event = count_change[RAS_LATE];

  // A clear empties the visible log at once; the noc_clk log follows with the bundle.
  always_ff @(posedge clk) begin
    if (rst) begin
      log_valid_q <= 1'b0;
      count_q     <= '0;
    end else if (wr_clear) begin
      log_valid_q <= 1'b0;
      count_q     <= '0;
    end else if (snap_accept) begin
      log_valid_q <= in_log_valid;
      count_q     <= in_count;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_accept && !wr_clear) begin
      log_kind_q <= in_kind;
      log_loc_q  <= in_loc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (ofs_ctrl) rdata = ctrl_q;
    if (ofs_to) rdata = to_q;
    if (ofs_inj) begin
      rdata                   = inj_q;
      rdata[RAS_INJ_DONE_LSB] = done_apb && !done_hidden;
    end
    if (ofs_log && log_valid_q) begin
      rdata[RAS_LOG_VALID_LSB]                = 1'b1;
      rdata[RAS_LOG_KIND_LSB+:RAS_LOG_KIND_W] = log_kind_q;
      rdata[RAS_LOG_NODE_LSB+:RAS_LOG_NODE_W] = log_loc_q.node;
      rdata[RAS_LOG_PORT_LSB+:RAS_LOG_PORT_W] = log_loc_q.port;
      rdata[RAS_LOG_VC_LSB+:RAS_LOG_VC_W]     = log_loc_q.vc;
    end
    for (int k = 0; k < RAS_NUM_KINDS; k++) begin
      if (ofs_cnt[k]) rdata[COUNT_W-1:0] = count_q[k];
    end
  end

endmodule
