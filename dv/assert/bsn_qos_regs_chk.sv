// Bound checker of bsn_qos_regs (bound into every instance by bsn_regs_bind.sv).
//
// Commit handshake: commit_valid stays high until commit_ready, and the setting set (cfg) is
// stable while commit_valid waits for its ready. Clear handshake: clear_valid stays high until
// clear_ready. The valids are never unknown out of reset. A COMMIT write leaves a commit request
// or commit_valid in the next cycle, and a CLEAR write clear_valid (no request is lost). One
// commit at a time: commit_valid rises only when every commit handed over has been applied.
// Checks start after the first reset and are off while rst is high.
module bsn_qos_regs_chk
  import bsn_qos_pkg::qos_cfg_t;
(
    input logic     clk,
    input logic     rst,
    input logic     wr_commit,
    input logic     wr_clear,
    input logic     commit_req,
    input logic     commit_applied,
    input qos_cfg_t cfg,
    input logic     commit_valid,
    input logic     commit_ready,
    input logic     clear_valid,
    input logic     clear_ready
);

  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_commit_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) commit_valid && !commit_ready
      |-> ##1 commit_valid)
  else $error("bsn_qos_regs_chk: commit_valid dropped before commit_ready");
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) commit_valid && !commit_ready
      |-> ##1 $stable(
      cfg
  ))
  else $error("bsn_qos_regs_chk: cfg changed while commit_valid waited for commit_ready");
  a_clear_hold :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) clear_valid && !clear_ready
      |-> ##1 clear_valid)
  else $error("bsn_qos_regs_chk: clear_valid dropped before clear_ready");
  a_commit_taken :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) wr_commit |-> ##1 (
      commit_valid || commit_req))
  else $error("bsn_qos_regs_chk: a COMMIT write raised neither a request nor commit_valid");
  a_clear_taken :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) wr_clear |-> ##1 clear_valid)
  else $error("bsn_qos_regs_chk: a CLEAR write did not raise clear_valid");
  a_commit_one :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !commit_valid ##1 commit_valid
      |-> $past(
      commit_applied
  ))
  else $error("bsn_qos_regs_chk: a commit offered while an earlier one was not applied");
  a_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !$isunknown(
      {commit_valid, clear_valid}
  ))
  else $error("bsn_qos_regs_chk: commit_valid or clear_valid unknown");

endmodule
