// Binds the regulator-register checker into every instance of bsn_qos_regs.
// Included in a build through dv/assert/bsn_regs_chk.f.
bind bsn_qos_regs bsn_qos_regs_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .wr_commit     (wr_commit),
    .wr_clear      (wr_clear),
    .commit_req    (commit_req_q),
    .commit_applied(commit_applied),
    .cfg           (qos.cfg),
    .commit_valid  (qos.commit_valid),
    .commit_ready  (qos.commit_ready),
    .clear_valid   (qos.clear_valid),
    .clear_ready   (qos.clear_ready)
);
