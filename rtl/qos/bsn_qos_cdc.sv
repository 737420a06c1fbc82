// bsn_qos_cdc: clock-domain crossing of the QoS regulator between apb_clk and the agent domain.
// Function: one bsn_hs_sync carries a command word {setting set, commit, clear} from apb_clk to
// the agent domain: it is offered while commit_valid or clear_valid is high, and both are taken
// together when both are high. A second bsn_hs_sync carries the status snapshot from the agent
// domain to apb_clk back to back: every time the source side is ready it captures the snapshot
// of that agent cycle, so each delivered snapshot is one cycle's coherent state.
// Latency: a command reaches the agent domain 3 to 4 agent cycles after its apb_clk handshake;
// a snapshot reaches apb_clk 3 to 4 apb_clk cycles after its capture.
// Handshakes: cfg.commit_valid/commit_ready and cfg.clear_valid/clear_ready (apb_clk); cmd_valid
// is a one-cycle strobe (agent domain); cfg.snap_valid a one-cycle strobe (apb_clk).
module bsn_qos_cdc
  import bsn_qos_pkg::*;
(
    // Agent domain: clock and synchronous reset
    input  logic                   agent_clk,
    input  logic                   agent_rst,
    // Agent domain: command strobe and word
    output logic                   cmd_valid,
    output logic                   cmd_commit,
    output logic                   cmd_clear,
    output qos_cfg_t               cmd_cfg,
    // Agent domain: status snapshot of this cycle
    input  qos_snap_t              snap,
    // apb_clk domain: clock, synchronous reset and the register block's port
    input  logic                   apb_clk,
    input  logic                   apb_rst,
           bsn_qos_cfg_if.reg_side cfg
);

  // Command word: the set and the two request flags.
  typedef struct packed {
    qos_cfg_t cfg;
    logic     commit;
    logic     clear;
  } qos_cmd_t;

  localparam int unsigned CMD_W = $bits(qos_cmd_t);
  localparam int unsigned SNAP_W = $bits(qos_snap_t);

  qos_cmd_t cmd_src;
  qos_cmd_t cmd_dst;
  logic     cmd_src_valid;
  logic     cmd_src_ready;
  logic     cmd_dst_valid;

  assign cmd_src.cfg      = cfg.cfg;
  assign cmd_src.commit   = cfg.commit_valid;
  assign cmd_src.clear    = cfg.clear_valid;
  assign cmd_src_valid    = cfg.commit_valid || cfg.clear_valid;

  // Taken in the cycle of cmd_src_valid && cmd_src_ready; ready without valid does no transfer.
  assign cfg.commit_ready = cmd_src_ready;
  assign cfg.clear_ready  = cmd_src_ready;

  bsn_hs_sync #(
      .WIDTH      (CMD_W),
      .SYNC_STAGES(2)
  ) u_cmd_sync (
      .src_clk  (apb_clk),
      .src_rst  (apb_rst),
      .src_valid(cmd_src_valid),
      .src_ready(cmd_src_ready),
      .src_data (cmd_src),
      .dst_clk  (agent_clk),
      .dst_rst  (agent_rst),
      .dst_valid(cmd_dst_valid),
      .dst_data (cmd_dst)
  );

  assign cmd_valid  = cmd_dst_valid;
  assign cmd_commit = cmd_dst_valid && cmd_dst.commit;
  assign cmd_clear  = cmd_dst_valid && cmd_dst.clear;
  assign cmd_cfg    = cmd_dst.cfg;

  // Snapshots back to back: the source is offered a word in every cycle.
  // The source is offered a word in every cycle, so its ready needs no use.
  logic unused_snap_ready;

  bsn_hs_sync #(
      .WIDTH      (SNAP_W),
      .SYNC_STAGES(2)
  ) u_snap_sync (
      .src_clk  (agent_clk),
      .src_rst  (agent_rst),
      .src_valid(1'b1),
      .src_ready(unused_snap_ready),
      .src_data (snap),
      .dst_clk  (apb_clk),
      .dst_rst  (apb_rst),
      .dst_valid(cfg.snap_valid),
      .dst_data (cfg.snap)
  );

endmodule
