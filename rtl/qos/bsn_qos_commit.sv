// bsn_qos_commit: pending commit, quiet-point detection and the applied setting set of the QoS
// regulator (agent domain).
// Function: a commit that arrives from the crossing (commit_valid, one cycle) is held in the
// pending register (a later one replaces it) and raises pending, which stops every new
// admission. It is applied at the first quiet point: no write burst in progress (every AW passed
// to dn has had its WLAST handshake on up) and no address request on dn (none raised and
// waiting for its handshake, hence none handshaked either, as pending admits none). Applying
// copies the pending set to the applied set, pulses apply, increments commit_epoch.
// Ordering: pending and the quiet point are registered terms, so the apply cycle admits nothing
// and the new set governs from the next cycle. A commit arriving in the apply cycle stays pending.
// Latency: apply at the earliest in the cycle after the commit arrives. Handshakes: none.
module bsn_qos_commit
  import bsn_qos_pkg::*;
#(
    parameter int unsigned WR_OPEN_W = 10
) (
    // Clock and synchronous reset (agent domain)
    input  logic                          clk,
    input  logic                          rst,
    // Commit from the crossing: one-cycle strobe with the set
    input  logic                          commit_valid,
    input  qos_cfg_t                      commit_cfg,
    // Write bursts: AW handshake on dn, WLAST handshake on up
    input  logic                          aw_dn_hs,
    input  logic                          wlast_up_hs,
    // Address requests on dn raised in an earlier cycle and still waiting
    input  logic                          ar_raised,
    input  logic                          aw_raised,
    // Commit state and the applied set
    output logic                          pending,
    output logic                          apply,
    output qos_cfg_t                      act_cfg,
    output logic        [QOS_DEPTH_W-1:0] pend_rd_depth,  // bucket depths of the pending set
    output logic        [QOS_DEPTH_W-1:0] pend_wr_depth,
    output logic        [QOS_EPOCH_W-1:0] commit_epoch,
    // Write bursts on dn without their WLAST yet (negative while W leads AW), for the checker
    output logic signed [  WR_OPEN_W-1:0] wr_open_q
);

  if (WR_OPEN_W < 2) begin : g_bad_wr_open_w
    $error("bsn_qos_commit: WR_OPEN_W must be at least 2 (signed count)");
  end

  logic                          pending_q;
  logic                          pending_d;
  logic signed [  WR_OPEN_W-1:0] wr_open_d;
  logic                          quiet;
  qos_cfg_t                      act_q;
  qos_cfg_t                      pend_q;
  logic        [QOS_EPOCH_W-1:0] epoch_q;

  // W may lead its AW on AXI: the count then goes negative, and no burst is in progress.
  always_comb begin
    wr_open_d = wr_open_q;
    if (aw_dn_hs && !wlast_up_hs) begin
      wr_open_d = wr_open_q + WR_OPEN_W'(1);
    end else if (wlast_up_hs && !aw_dn_hs) begin
      wr_open_d = wr_open_q - WR_OPEN_W'(1);
    end
  end

  assign quiet = pending_q && (wr_open_q <= 0) && !ar_raised && !aw_raised;
  assign apply = quiet;

  always_comb begin
    pending_d = pending_q;
    if (commit_valid) begin
      pending_d = 1'b1;
    end else if (apply) begin
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_q <= 1'b0;
      wr_open_q <= '0;
      act_q     <= '0;
      epoch_q   <= '0;
    end else begin
      pending_q <= pending_d;
      wr_open_q <= wr_open_d;
      if (apply) begin
        act_q   <= pend_q;
        epoch_q <= epoch_q + QOS_EPOCH_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      pend_q <= commit_cfg;
    end
  end

  assign pending       = pending_q;
  assign act_cfg       = act_q;
  assign pend_rd_depth = pend_q.rd.depth;
  assign pend_wr_depth = pend_q.wr.depth;
  assign commit_epoch  = epoch_q;

endmodule
