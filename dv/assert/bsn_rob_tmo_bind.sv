// Binds the response-timeout checker into every bsn_rob_tmo. Included in a build through
// dv/assert/bsn_rob_chk.f.
bind bsn_rob_tmo bsn_rob_tmo_chk #(
    .ENTRIES(ENTRIES),
    .BOUND_W(BOUND_W)
) u_rob_tmo_chk (
    .clk      (clk),
    .rst      (rst),
    .on_q     (on_q),
    .tick_q   (tick_q),
    .bound    (bound),
    .alloc_oh (alloc_oh),
    .slot_wait(slot_wait),
    .cnt_q    (cnt_q),
    .due_q    (due_q),
    .sel_q    (sel_q),
    .exp_q    (exp_q),
    .gen_q    (gen_q),
    .expire_oh(expire_oh),
    .tmo_valid(tmo_valid)
);
