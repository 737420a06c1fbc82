// Binds the fabric-quiesce checkers: the quiesce controller and the request paths of every
// initiator NI. Included in the top-level builds through dv/assert/bsn_qch_chk.f.
bind bsn_qch_ctrl bsn_qch_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .qreq_n_s    (qreq_n_s),
    .qaccept_n   (qaccept_n),
    .qdeny       (qdeny),
    .fab_quiesced(fab_quiesced),
    .drained     (drained_q)
);

bind bsn_ini_req bsn_ini_hold_chk u_hold_chk (
    .clk      (clk),
    .rst      (rst),
    .hold     (hold),
    .ax_accept(ax_accept)
);
