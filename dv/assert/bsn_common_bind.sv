// Binds the common-cell checkers into every instance of the common cells.
// Included in a build through dv/assert/bsn_common_chk.f.
bind bsn_fifo bsn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (.*);

bind bsn_skid_buf bsn_skid_buf_chk #(.WIDTH(WIDTH)) u_chk (.*);

bind bsn_async_fifo bsn_async_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .SYNC_STAGES(SYNC_STAGES)
) u_chk (
    .*,
    .rd_sync_q(u_rd_ptr_sync.sync_q),
    .wr_sync_q(u_wr_ptr_sync.sync_q)
);

bind bsn_hs_sync bsn_hs_sync_chk #(.WIDTH(WIDTH)) u_chk (.*);

bind bsn_arb_prio bsn_arb_prio_chk #(.N(N)) u_chk (.*);

bind bsn_arb_rr bsn_arb_rr_chk #(.N(N)) u_chk (.*);

bind bsn_credit_cnt bsn_credit_cnt_chk #(.DEPTH(DEPTH)) u_chk (.*);

bind bsn_arb_2class bsn_arb_2class_chk #(
    .RUN           (RUN),
    .LO_IDLE_CLEARS(LO_IDLE_CLEARS)
) u_chk (.*);
