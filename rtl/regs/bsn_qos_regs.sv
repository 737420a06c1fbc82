// bsn_qos_regs: the register block's part for one QoS regulator (block QOS at BASE in the map).
// Function: the shadow setting registers, the send register that holds the committed set (cfg)
// stable while the commit is handed over, the commit and counter-clear handshakes with their
// handed-over counts, the counters of the latest accepted status snapshot, and QOS_STATUS.
// A commit copies the shadow set into the send register, so shadow writes are never held or
// lost. Commits are handed over one at a time: a COMMIT written while an earlier one is not yet
// applied waits and then sends the shadow set as it is at that time. A CLEAR written while an
// earlier one waits for its ready is queued one deep.
// Latency: zero-wait APB (read data and hit are combinational on the offset); commit_valid (no
// commit pending) and clear_valid rise the cycle after the write; an accepted snapshot shows in
// the next cycle.
// Handshakes: commit_valid / clear_valid stay high until their ready; cfg changes only in the
// cycle after a commit handshake. snap_valid is a one-cycle pulse per snapshot. sat_event and
// urg_event are one-cycle pulses toward IRQ_STATUS.
module bsn_qos_regs
  import bsn_regs_pkg::*;
  import bsn_qos_pkg::qos_cfg_t;
  import bsn_qos_pkg::qos_cnt_t;
  import bsn_qos_pkg::QOS_EPOCH_W;
  import bsn_qos_pkg::QOS_URG_EVT_W;
#(
    parameter logic [11:0] BASE = REG_QOS_BASE  // offset of this regulator's block
) (
    // apb_clk domain: clock and synchronous reset
    input  logic                      clk,
    input  logic                      rst,
    // APB access phase, decoded by the register block
    input  logic                      access,
    input  logic                      write,
    input  logic               [11:0] ofs,
    input  logic               [31:0] wdata,
    input  logic               [31:0] wmask,      // write strobes expanded to bits
    output logic                      hit,        // ofs is a register of this block
    output logic               [31:0] rdata,      // read value of ofs, zero when not hit
    // Regulator: settings, commit, clear and status snapshots
           bsn_qos_cfg_if.regs        qos,
    // Interrupt events (one-cycle pulses)
    output logic                      sat_event,
    output logic                      urg_event
);
  localparam int unsigned SAT_W = 4;

  // Register selects.
  logic ofs_ctrl;
  logic ofs_rd_rate;
  logic ofs_rd_depth;
  logic ofs_wr_rate;
  logic ofs_wr_depth;
  logic ofs_outst;
  logic ofs_urg;
  logic ofs_commit;
  logic ofs_status;
  logic ofs_rd_bytes;
  logic ofs_wr_bytes;
  logic ofs_rd_stall;
  logic ofs_wr_stall;

  assign ofs_ctrl = (ofs == BASE + REG_QOS_CTRL);
  assign ofs_rd_rate = (ofs == BASE + REG_QOS_RD_RATE);
  assign ofs_rd_depth = (ofs == BASE + REG_QOS_RD_DEPTH);
  assign ofs_wr_rate = (ofs == BASE + REG_QOS_WR_RATE);
  assign ofs_wr_depth = (ofs == BASE + REG_QOS_WR_DEPTH);
  assign ofs_outst = (ofs == BASE + REG_QOS_OUTST);
  assign ofs_urg = (ofs == BASE + REG_QOS_URG);
  assign ofs_commit = (ofs == BASE + REG_QOS_COMMIT);
  assign ofs_status = (ofs == BASE + REG_QOS_STATUS);
  assign ofs_rd_bytes = (ofs == BASE + REG_QOS_RD_BYTES);
  assign ofs_wr_bytes = (ofs == BASE + REG_QOS_WR_BYTES);
  assign ofs_rd_stall = (ofs == BASE + REG_QOS_RD_STALL);
  assign ofs_wr_stall = (ofs == BASE + REG_QOS_WR_STALL);

  assign hit = ofs_ctrl || ofs_rd_rate || ofs_rd_depth || ofs_wr_rate || ofs_wr_depth ||
      ofs_outst || ofs_urg || ofs_commit || ofs_status || ofs_rd_bytes || ofs_wr_bytes ||
      ofs_rd_stall || ofs_wr_stall;

  // ---------------------------------------------------------------------------------------------
  // Shadow setting registers
  // ---------------------------------------------------------------------------------------------
  // Byte-strobed write of one field (at most FLD_MAX_W bits) that starts at bit lsb of the word.
  localparam int unsigned FLD_MAX_W = 16;

  function automatic logic [FLD_MAX_W-1:0] fld_wr(logic [FLD_MAX_W-1:0] old, int unsigned lsb);
    logic [FLD_MAX_W-1:0] m;
    logic [FLD_MAX_W-1:0] d;
    m = FLD_MAX_W'(wmask >> lsb);
    d = FLD_MAX_W'(wdata >> lsb);
    return (old & ~m) | (d & m);
  endfunction

  qos_cfg_t shadow_q;
  qos_cfg_t shadow_d;
  logic     wr;

  assign wr = access && write;

  always_comb begin
    shadow_d = shadow_q;
    if (wr && ofs_ctrl) begin
      shadow_d.rd.bucket_en = 1'(fld_wr(16'(shadow_q.rd.bucket_en), QOS_CTRL_RD_EN_LSB));
      shadow_d.wr.bucket_en = 1'(fld_wr(16'(shadow_q.wr.bucket_en), QOS_CTRL_WR_EN_LSB));
      shadow_d.rd.ovr_en    = 1'(fld_wr(16'(shadow_q.rd.ovr_en), QOS_CTRL_RD_OVR_EN_LSB));
      shadow_d.wr.ovr_en    = 1'(fld_wr(16'(shadow_q.wr.ovr_en), QOS_CTRL_WR_OVR_EN_LSB));
      shadow_d.rd.ovr_qos   = 4'(fld_wr(16'(shadow_q.rd.ovr_qos), QOS_CTRL_RD_OVR_QOS_LSB));
      shadow_d.wr.ovr_qos   = 4'(fld_wr(16'(shadow_q.wr.ovr_qos), QOS_CTRL_WR_OVR_QOS_LSB));
      shadow_d.urg_qos      = 4'(fld_wr(16'(shadow_q.urg_qos), QOS_CTRL_URG_QOS_LSB));
    end
    if (wr && ofs_rd_rate) shadow_d.rd.rate = fld_wr(shadow_q.rd.rate, QOS_RD_RATE_RATE_LSB);
    if (wr && ofs_rd_depth) shadow_d.rd.depth = fld_wr(shadow_q.rd.depth, QOS_RD_DEPTH_DEPTH_LSB);
    if (wr && ofs_wr_rate) shadow_d.wr.rate = fld_wr(shadow_q.wr.rate, QOS_WR_RATE_RATE_LSB);
    if (wr && ofs_wr_depth) shadow_d.wr.depth = fld_wr(shadow_q.wr.depth, QOS_WR_DEPTH_DEPTH_LSB);
    if (wr && ofs_outst) begin
      shadow_d.rd.max_outst = 8'(fld_wr(16'(shadow_q.rd.max_outst), QOS_OUTST_RD_MAX_LSB));
      shadow_d.wr.max_outst = 8'(fld_wr(16'(shadow_q.wr.max_outst), QOS_OUTST_WR_MAX_LSB));
    end
    if (wr && ofs_urg) shadow_d.urg_bound = fld_wr(shadow_q.urg_bound, QOS_URG_BOUND_LSB);
  end

  // ---------------------------------------------------------------------------------------------
  // Commit and clear: request registers, handed-over counts
  // ---------------------------------------------------------------------------------------------
  logic                       wr_commit;
  logic                       wr_clear;
  logic                       commit_fire;
  logic                       clear_fire;
  logic                       commit_req_q;  // COMMIT written, its set not yet loaded
  logic                       commit_req_d;
  logic                       commit_valid_q;
  logic                       commit_valid_d;
  logic                       commit_applied;
  logic                       send_load;
  qos_cfg_t                   send_q;
  logic                       clear_valid_q;
  logic                       clear_valid_d;
  logic                       clear_again_q;
  logic                       clear_again_d;
  logic     [QOS_EPOCH_W-1:0] commits_sent_q;
  logic     [QOS_EPOCH_W-1:0] clears_sent_q;
  logic     [QOS_EPOCH_W-1:0] commit_epoch_q;  // applied commits, from the latest snapshot

  assign wr_commit = wr && ofs_commit && wmask[QOS_COMMIT_COMMIT_LSB] &&
      wdata[QOS_COMMIT_COMMIT_LSB];
  assign wr_clear = wr && ofs_commit && wmask[QOS_COMMIT_CLEAR_LSB] && wdata[QOS_COMMIT_CLEAR_LSB];
  assign commit_fire = commit_valid_q && qos.commit_ready;
  assign clear_fire = clear_valid_q && qos.clear_ready;

  // One commit at a time: a set is loaded into the send register and offered only when every
  // set handed over before has been applied. The regulator therefore never holds two commits
  // (it would replace the pending one and count one application for two hand-overs), and
  // PENDING clears exactly when the last written COMMIT has taken effect. A COMMIT written while
  // an earlier one is pending waits in commit_req_q and sends the shadow set as it is when it is
  // loaded; COMMITs written while one waits merge into it.
  assign commit_applied = (commits_sent_q == commit_epoch_q);
  assign send_load = (commit_req_q || wr_commit) && !commit_valid_q && commit_applied;

  always_comb begin
    commit_req_d   = (commit_req_q || wr_commit) && !send_load;
    commit_valid_d = commit_valid_q;
    if (send_load) begin
      commit_valid_d = 1'b1;
    end else if (commit_fire) begin
      commit_valid_d = 1'b0;
    end
  end

  // A CLEAR written while an earlier one waits for its ready is queued (one deep; further CLEARs
  // merge into it) and offered again after the handshake.
  always_comb begin
    clear_valid_d = clear_valid_q;
    clear_again_d = clear_again_q;
    if (clear_fire) begin
      clear_valid_d = clear_again_q;
      clear_again_d = 1'b0;
    end
    if (wr_clear) begin
      if (clear_valid_q && !clear_fire) clear_again_d = 1'b1;
      clear_valid_d = 1'b1;
    end
  end

  assign qos.cfg          = send_q;
  assign qos.commit_valid = commit_valid_q;
  assign qos.clear_valid  = clear_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Status snapshots
  // ---------------------------------------------------------------------------------------------
  // A snapshot whose clear epoch differs from the clears handed over was taken before the latest
  // clear was applied; while a clear is requested (written, not yet handed over) every snapshot
  // predates it. Both are dropped, as is a snapshot in the cycle of a CLEAR write, so after a
  // CLEAR the counters read zero or newer values. The commit epoch is taken from every snapshot.
  logic                         snap_accept;
  qos_cnt_t                     cnt_q;
  logic     [        SAT_W-1:0] sat_prev_q;
  logic     [QOS_URG_EVT_W-1:0] urg_prev_q;
  logic     [  QOS_EPOCH_W-1:0] clear_epoch_q;
  logic                         stat_sat_q;
  logic                         stat_sat_d;
  logic                         stat_urg_q;
  logic                         stat_urg_d;
  logic                         commit_pending;
  logic                         clear_pending;

  assign snap_accept = qos.snap_valid && !clear_valid_q && !wr_clear &&
      (qos.snap.clear_epoch == clears_sent_q);
  assign sat_event = snap_accept && |(qos.snap.sat & ~sat_prev_q);
  assign urg_event = snap_accept && (qos.snap.urg_events != urg_prev_q);

  // QOS_STATUS: W1C; CLEAR also clears SAT; an event in the same cycle wins.
  always_comb begin
    stat_sat_d = stat_sat_q;
    stat_urg_d = stat_urg_q;
    if (wr && ofs_status && wmask[QOS_STATUS_SAT_LSB] && wdata[QOS_STATUS_SAT_LSB]) begin
      stat_sat_d = 1'b0;
    end
    if (wr && ofs_status && wmask[QOS_STATUS_URG_LSB] && wdata[QOS_STATUS_URG_LSB]) begin
      stat_urg_d = 1'b0;
    end
    if (wr_clear) stat_sat_d = 1'b0;
    if (sat_event) stat_sat_d = 1'b1;
    if (urg_event) stat_urg_d = 1'b1;
  end

  assign commit_pending = commit_req_q || commit_valid_q || !commit_applied;
  assign clear_pending  = clear_valid_q || (clears_sent_q != clear_epoch_q);

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_q       <= '0;
      send_q         <= '0;
      commit_req_q   <= 1'b0;
      commit_valid_q <= 1'b0;
      clear_valid_q  <= 1'b0;
      clear_again_q  <= 1'b0;
      commits_sent_q <= '0;
      clears_sent_q  <= '0;
      stat_sat_q     <= 1'b0;
      stat_urg_q     <= 1'b0;
    end else begin
      shadow_q       <= shadow_d;
      commit_req_q   <= commit_req_d;
      commit_valid_q <= commit_valid_d;
      clear_valid_q  <= clear_valid_d;
      clear_again_q  <= clear_again_d;
      commits_sent_q <= commits_sent_q + QOS_EPOCH_W'(commit_fire);
      clears_sent_q  <= clears_sent_q + QOS_EPOCH_W'(clear_fire);
      stat_sat_q     <= stat_sat_d;
      stat_urg_q     <= stat_urg_d;
      if (send_load) send_q <= shadow_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_q          <= '0;
      sat_prev_q     <= '0;
      urg_prev_q     <= '0;
      commit_epoch_q <= '0;
      clear_epoch_q  <= '0;
    end else begin
      if (qos.snap_valid) begin
        commit_epoch_q <= qos.snap.commit_epoch;
        clear_epoch_q  <= qos.snap.clear_epoch;
      end
      if (wr_clear) begin
        cnt_q      <= '0;
        sat_prev_q <= '0;
      end else if (snap_accept) begin
        cnt_q      <= qos.snap.cnt;
        sat_prev_q <= qos.snap.sat;
      end
      if (snap_accept) urg_prev_q <= qos.snap.urg_events;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (ofs_ctrl) begin
      rdata[QOS_CTRL_RD_EN_LSB]                             = shadow_q.rd.bucket_en;
      rdata[QOS_CTRL_WR_EN_LSB]                             = shadow_q.wr.bucket_en;
      rdata[QOS_CTRL_RD_OVR_EN_LSB]                         = shadow_q.rd.ovr_en;
      rdata[QOS_CTRL_WR_OVR_EN_LSB]                         = shadow_q.wr.ovr_en;
      rdata[QOS_CTRL_RD_OVR_QOS_LSB+:QOS_CTRL_RD_OVR_QOS_W] = shadow_q.rd.ovr_qos;
      rdata[QOS_CTRL_WR_OVR_QOS_LSB+:QOS_CTRL_WR_OVR_QOS_W] = shadow_q.wr.ovr_qos;
      rdata[QOS_CTRL_URG_QOS_LSB+:QOS_CTRL_URG_QOS_W]       = shadow_q.urg_qos;
    end
    if (ofs_rd_rate) rdata[QOS_RD_RATE_RATE_LSB+:QOS_RD_RATE_RATE_W] = shadow_q.rd.rate;
    if (ofs_rd_depth) rdata[QOS_RD_DEPTH_DEPTH_LSB+:QOS_RD_DEPTH_DEPTH_W] = shadow_q.rd.depth;
    if (ofs_wr_rate) rdata[QOS_WR_RATE_RATE_LSB+:QOS_WR_RATE_RATE_W] = shadow_q.wr.rate;
    if (ofs_wr_depth) rdata[QOS_WR_DEPTH_DEPTH_LSB+:QOS_WR_DEPTH_DEPTH_W] = shadow_q.wr.depth;
    if (ofs_outst) begin
      rdata[QOS_OUTST_RD_MAX_LSB+:QOS_OUTST_RD_MAX_W] = shadow_q.rd.max_outst;
      rdata[QOS_OUTST_WR_MAX_LSB+:QOS_OUTST_WR_MAX_W] = shadow_q.wr.max_outst;
    end
    if (ofs_urg) rdata[QOS_URG_BOUND_LSB+:$bits(shadow_q.urg_bound)] = shadow_q.urg_bound;
    if (ofs_commit) begin
      rdata[QOS_COMMIT_PENDING_LSB]                   = commit_pending;
      rdata[QOS_COMMIT_CLEAR_PENDING_LSB]             = clear_pending;
      rdata[QOS_COMMIT_EPOCH_LSB+:QOS_COMMIT_EPOCH_W] = commit_epoch_q;
    end
    if (ofs_status) begin
      rdata[QOS_STATUS_SAT_LSB] = stat_sat_q;
      rdata[QOS_STATUS_URG_LSB] = stat_urg_q;
    end
    if (ofs_rd_bytes) rdata = cnt_q.rd_bytes;
    if (ofs_wr_bytes) rdata = cnt_q.wr_bytes;
    if (ofs_rd_stall) rdata = cnt_q.rd_stall;
    if (ofs_wr_stall) rdata = cnt_q.wr_stall;
  end

endmodule
