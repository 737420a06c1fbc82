// bsn_pm_regs: the register block's part for router clock gating and fabric quiesce (0x600-0x6ff).
// Function: PM_IDLE, PM_CNT_SEL and QCH_CTRL on apb_clk, sent to noc_clk as one handshake bundle
// (latest values win; a counter clear rides along as a flag); on noc_clk a registered
// multiplexer picks the selected router's gated-cycle counter, and the status word (routers
// asleep, counter saturation, that counter and its node, the quiesce state and counts) returns
// as back-to-back handshake snapshots. A snapshot taken before a clear reached noc_clk carries
// the older clear epoch and is dropped. Interrupt events: a snapshot whose accept or deny count
// differs from the last accepted one, and the saturation flag rising.
// Latency: zero-wait APB (read data and hit combinational on the offset); a write reaches
// noc_clk after one bundle handshake; a snapshot reaches apb_clk SYNC_STAGES + 1 apb_clk edges
// after its capture.
// Handshakes: none at the ports (levels and one-cycle pulses: cnt_clear on noc_clk, the events
// on apb_clk); the crossings are the four-phase handshakes inside bsn_hs_sync.
module bsn_pm_regs
  import bsn_regs_pkg::*;
#(
    parameter int unsigned NUM_NODES = 16
) (
    // apb_clk domain: clock, synchronous reset, APB access phase decoded by the register block
    input  logic                       apb_clk,
    input  logic                       apb_rst,
    input  logic                       access,
    input  logic                       write,
    input  logic [         11:0]       ofs,
    input  logic [         31:0]       wdata,
    input  logic [         31:0]       wmask,           // write strobes expanded to bits
    output logic                       hit,             // ofs is a register of this part
    output logic [         31:0]       rdata,           // read value of ofs, zero when not hit
    output logic                       quiesced_event,
    output logic                       denied_event,
    output logic                       sat_event,
    // noc_clk domain: clock, synchronous reset, settings to the mesh and the quiesce controller
    input  logic                       noc_clk,
    input  logic                       noc_rst,
    output logic [         15:0]       idle_time,
    output logic                       cnt_clear,
    output logic                       sw_req,
    output logic [         15:0]       deny_bound,
    // noc_clk domain: status of the routers and the quiesce controller
    input  logic [NUM_NODES-1:0]       rtr_asleep,
    input  logic [NUM_NODES-1:0][31:0] gated_cnt,
    input  logic                       gated_sat,
    input  logic [          1:0]       q_state,
    input  logic                       q_req,
    input  logic                       q_active,
    input  logic                       q_drained,
    input  logic [          7:0]       accept_cnt,
    input  logic [          7:0]       deny_cnt
);
  localparam int unsigned NODE_W = PM_CNT_SEL_NODE_W;
  localparam int unsigned SEL_NODES = 2 ** NODE_W;
  localparam int unsigned ASLEEP_W = PM_STATUS_ASLEEP_W;
  localparam int unsigned CTRL_W = 1 + 1 + QCH_CTRL_DENY_BOUND_W + NODE_W + PM_IDLE_CYCLES_W;
  localparam int unsigned SNAP_W = 1 + ASLEEP_W + 1 + 32 + NODE_W + 2 + 1 + 1 + 1 + 8 + 8;

  if ((NUM_NODES > ASLEEP_W) || (NUM_NODES > SEL_NODES)) begin : g_bad_nodes
    $error("bsn_pm_regs: the mesh does not fit PM_STATUS.ASLEEP or PM_CNT_SEL.NODE");
  end
  if ((PM_CNT_VALUE_COUNT_W != 32) || (PM_IDLE_CYCLES_W != 16) ||
      (QCH_CTRL_DENY_BOUND_W != 16)) begin : g_bad_fields
    $error("bsn_pm_regs: the register fields do not match the port widths");
  end

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: registers
  // ---------------------------------------------------------------------------------------------
  logic                        ofs_idle;
  logic                        ofs_status;
  logic                        ofs_sel;
  logic                        ofs_value;
  logic                        ofs_qctrl;
  logic                        ofs_qstatus;
  logic [PM_IDLE_CYCLES_W-1:0] idle_q;
  logic [          NODE_W-1:0] sel_q;
  logic                        sw_req_q;
  logic [                15:0] bound_q;
  logic                        ctrl_pending_q;
  logic                        clear_pending_q;
  logic                        epoch_q;  // clears sent to noc_clk, wrapping
  logic                        ctrl_src_ready;
  logic                        wr_idle;
  logic                        wr_sel;
  logic                        wr_clear;
  logic                        wr_qctrl;

  assign ofs_idle    = (ofs == REG_PM_IDLE);
  assign ofs_status  = (ofs == REG_PM_STATUS);
  assign ofs_sel     = (ofs == REG_PM_CNT_SEL);
  assign ofs_value   = (ofs == REG_PM_CNT_VALUE);
  assign ofs_qctrl   = (ofs == REG_QCH_CTRL);
  assign ofs_qstatus = (ofs == REG_QCH_STATUS);
  assign hit         = ofs_idle || ofs_status || ofs_sel || ofs_value || ofs_qctrl || ofs_qstatus;

  assign wr_idle     = access && write && ofs_idle;
  assign wr_sel      = access && write && ofs_sel;
  assign wr_clear    = wr_sel && wmask[PM_CNT_SEL_CLEAR_LSB] && wdata[PM_CNT_SEL_CLEAR_LSB];
  assign wr_qctrl    = access && write && ofs_qctrl;

  // Byte-strobed write of a field of width w at bit lsb.
  function automatic logic [31:0] fld_wr(logic [31:0] old, int unsigned lsb, int unsigned w);
    logic [31:0] m;
    m = ((32'd1 << w) - 32'd1) << lsb;
    m = m & wmask;
    return ((old << lsb) & ~m | (wdata & m)) >> lsb;
  endfunction

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      idle_q          <= PM_IDLE_CYCLES_RESET;
      sel_q           <= PM_CNT_SEL_NODE_RESET;
      sw_req_q        <= QCH_CTRL_SW_REQ_RESET;
      bound_q         <= QCH_CTRL_DENY_BOUND_RESET;
      ctrl_pending_q  <= 1'b0;
      clear_pending_q <= 1'b0;
      epoch_q         <= 1'b0;
    end else begin
      if (wr_idle) idle_q <= 16'(fld_wr(32'(idle_q), PM_IDLE_CYCLES_LSB, PM_IDLE_CYCLES_W));
      if (wr_sel) sel_q <= NODE_W'(fld_wr(32'(sel_q), PM_CNT_SEL_NODE_LSB, NODE_W));
      if (wr_qctrl) begin
        sw_req_q <= 1'(fld_wr(32'(sw_req_q), QCH_CTRL_SW_REQ_LSB, 1));
        bound_q  <= 16'(fld_wr(32'(bound_q), QCH_CTRL_DENY_BOUND_LSB, 16));
      end
      // The bundle is sent as soon as the synchronizer is free, with the latest values; a clear
      // written while one waits merges into it.
      if (ctrl_pending_q && ctrl_src_ready) begin
        ctrl_pending_q  <= 1'b0;
        clear_pending_q <= 1'b0;
        if (clear_pending_q) epoch_q <= !epoch_q;
      end
      if (wr_idle || wr_sel || wr_qctrl) ctrl_pending_q <= 1'b1;
      if (wr_clear) clear_pending_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Crossing to noc_clk: settings bundle
  // ---------------------------------------------------------------------------------------------
  logic              ctrl_dst_valid;
  logic [CTRL_W-1:0] ctrl_dst_data;

  bsn_hs_sync #(
      .WIDTH(CTRL_W)
  ) u_ctrl_sync (
      .src_clk  (apb_clk),
      .src_rst  (apb_rst),
      .src_valid(ctrl_pending_q),
      .src_ready(ctrl_src_ready),
      .src_data ({clear_pending_q, sw_req_q, bound_q, sel_q, idle_q}),
      .dst_clk  (noc_clk),
      .dst_rst  (noc_rst),
      .dst_valid(ctrl_dst_valid),
      .dst_data (ctrl_dst_data)
  );

  // ---------------------------------------------------------------------------------------------
  // noc_clk domain: settings, counter multiplexer and status word
  // ---------------------------------------------------------------------------------------------
  logic [         15:0]       noc_idle_q;
  logic [   NODE_W-1:0]       noc_sel_q;
  logic                       noc_sw_req_q;
  logic [         15:0]       noc_bound_q;
  logic                       noc_clear_q;
  logic                       noc_epoch_q;
  logic [SEL_NODES-1:0][31:0] cnt_padded;
  logic [         31:0]       cnt_mux_q;
  logic [   NODE_W-1:0]       cnt_node_q;
  logic [ ASLEEP_W-1:0]       asleep_q;
  logic                       sat_q;
  logic [          1:0]       q_state_q;
  logic [          3:0]       q_flags_q;  // {drained, active, req} and a spare zero
  logic [          7:0]       accept_q;
  logic [          7:0]       deny_q;
  logic                       snap_ready;

  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      noc_idle_q   <= PM_IDLE_CYCLES_RESET;
      noc_sel_q    <= PM_CNT_SEL_NODE_RESET;
      noc_sw_req_q <= QCH_CTRL_SW_REQ_RESET;
      noc_bound_q  <= QCH_CTRL_DENY_BOUND_RESET;
      noc_clear_q  <= 1'b0;
      noc_epoch_q  <= 1'b0;
    end else begin
      noc_clear_q <= ctrl_dst_valid && ctrl_dst_data[CTRL_W-1];
      if (ctrl_dst_valid) begin
        {noc_sw_req_q, noc_bound_q, noc_sel_q, noc_idle_q} <= ctrl_dst_data[CTRL_W-2:0];
        if (ctrl_dst_data[CTRL_W-1]) noc_epoch_q <= !noc_epoch_q;
      end
    end
  end

  assign idle_time  = noc_idle_q;
  assign cnt_clear  = noc_clear_q;
  assign sw_req     = noc_sw_req_q;
  assign deny_bound = noc_bound_q;

  always_comb begin
    cnt_padded = '0;
    for (int n = 0; n < NUM_NODES; n++) cnt_padded[n] = gated_cnt[n];
  end

  // The status registers load every cycle; the counter and its node load together, so the
  // snapshot pairs a count with its own node.
  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      cnt_mux_q  <= '0;
      cnt_node_q <= '0;
      asleep_q   <= '0;
      sat_q      <= 1'b0;
      q_state_q  <= '0;
      q_flags_q  <= '0;
      accept_q   <= '0;
      deny_q     <= '0;
    end else begin
      cnt_mux_q  <= cnt_padded[noc_sel_q];
      cnt_node_q <= noc_sel_q;
      asleep_q   <= ASLEEP_W'(rtr_asleep);
      sat_q      <= gated_sat;
      q_state_q  <= q_state;
      q_flags_q  <= {1'b0, q_drained, q_active, q_req};
      accept_q   <= accept_cnt;
      deny_q     <= deny_cnt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Crossing to apb_clk: status snapshots, back to back
  // ---------------------------------------------------------------------------------------------
  logic              snap_dst_valid;
  logic [SNAP_W-1:0] snap_dst_data;

  bsn_hs_sync #(
      .WIDTH(SNAP_W)
  ) u_snap_sync (
      .src_clk(noc_clk),
      .src_rst(noc_rst),
      .src_valid(1'b1),
      .src_ready(snap_ready),
      .src_data({
        noc_epoch_q,
        asleep_q,
        sat_q,
        cnt_mux_q,
        cnt_node_q,
        q_state_q,
        q_flags_q[2:0],
        accept_q,
        deny_q
      }),
      .dst_clk(apb_clk),
      .dst_rst(apb_rst),
      .dst_valid(snap_dst_valid),
      .dst_data(snap_dst_data)
  );

  // The ready of a source that always offers carries no information; the spare flag is zero.
  logic unused_snap;
  assign unused_snap = ^{snap_ready, q_flags_q[3]};

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: latest accepted snapshot and interrupt events
  // ---------------------------------------------------------------------------------------------
  logic                snap_epoch;
  logic [ASLEEP_W-1:0] snap_asleep;
  logic                snap_sat;
  logic [        31:0] snap_cnt;
  logic [  NODE_W-1:0] snap_node;
  logic [         1:0] snap_state;
  logic [         2:0] snap_flags;
  logic [         7:0] snap_accept_cnt;
  logic [         7:0] snap_deny_cnt;
  logic                snap_accept;
  logic                seen_q;  // a snapshot was accepted since reset
  logic [ASLEEP_W-1:0] asleep_apb_q;
  logic                sat_apb_q;
  logic [        31:0] cnt_apb_q;
  logic [  NODE_W-1:0] node_apb_q;
  logic [         1:0] state_apb_q;
  logic [         2:0] flags_apb_q;
  logic [         7:0] accepts_apb_q;
  logic [         7:0] denies_apb_q;

  assign {snap_epoch, snap_asleep, snap_sat, snap_cnt, snap_node, snap_state, snap_flags,
          snap_accept_cnt, snap_deny_cnt} = snap_dst_data;
  // A snapshot from before the last clear reached noc_clk, or taken while a clear waits to be
  // sent, is dropped.
  assign snap_accept = snap_dst_valid && !clear_pending_q && (snap_epoch == epoch_q);

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      seen_q        <= 1'b0;
      asleep_apb_q  <= '0;
      sat_apb_q     <= 1'b0;
      cnt_apb_q     <= '0;
      node_apb_q    <= '0;
      state_apb_q   <= '0;
      flags_apb_q   <= '0;
      accepts_apb_q <= '0;
      denies_apb_q  <= '0;
    end else if (wr_clear) begin
      // A clear empties the visible counter and flag at once; noc_clk follows.
      sat_apb_q <= 1'b0;
      cnt_apb_q <= '0;
    end else if (snap_accept) begin
      seen_q        <= 1'b1;
      asleep_apb_q  <= snap_asleep;
      sat_apb_q     <= snap_sat;
      cnt_apb_q     <= snap_cnt;
      node_apb_q    <= snap_node;
      state_apb_q   <= snap_state;
      flags_apb_q   <= snap_flags;
      accepts_apb_q <= snap_accept_cnt;
      denies_apb_q  <= snap_deny_cnt;
    end
  end

  assign quiesced_event = snap_accept && !wr_clear && seen_q && (snap_accept_cnt != accepts_apb_q);
  assign denied_event   = snap_accept && !wr_clear && seen_q && (snap_deny_cnt != denies_apb_q);
  assign sat_event      = snap_accept && !wr_clear && snap_sat && !sat_apb_q;

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (access && !write) begin
      if (ofs_idle) rdata[PM_IDLE_CYCLES_LSB+:PM_IDLE_CYCLES_W] = idle_q;
      if (ofs_status) begin
        rdata[PM_STATUS_ASLEEP_LSB+:ASLEEP_W] = asleep_apb_q;
        rdata[PM_STATUS_SAT_LSB]              = sat_apb_q;
      end
      if (ofs_sel) begin
        rdata[PM_CNT_SEL_NODE_LSB+:NODE_W]                      = sel_q;
        rdata[PM_CNT_SEL_SNAP_NODE_LSB+:PM_CNT_SEL_SNAP_NODE_W] = node_apb_q;
      end
      if (ofs_value) rdata = cnt_apb_q;
      if (ofs_qctrl) begin
        rdata[QCH_CTRL_SW_REQ_LSB]                            = sw_req_q;
        rdata[QCH_CTRL_DENY_BOUND_LSB+:QCH_CTRL_DENY_BOUND_W] = bound_q;
      end
      if (ofs_qstatus) begin
        rdata[QCH_STATUS_STATE_LSB+:QCH_STATUS_STATE_W]     = state_apb_q;
        rdata[QCH_STATUS_QREQ_LSB]                          = flags_apb_q[0];
        rdata[QCH_STATUS_QACTIVE_LSB]                       = flags_apb_q[1];
        rdata[QCH_STATUS_DRAINED_LSB]                       = flags_apb_q[2];
        rdata[QCH_STATUS_ACCEPTS_LSB+:QCH_STATUS_ACCEPTS_W] = accepts_apb_q;
        rdata[QCH_STATUS_DENIES_LSB+:QCH_STATUS_DENIES_W]   = denies_apb_q;
      end
    end
  end

endmodule
