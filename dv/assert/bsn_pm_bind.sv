// Binds the clock-gating checker into the controller of every router.
// Included in every build with routers through dv/assert/bsn_router_chk.f.
bind bsn_rtr_pm bsn_rtr_pm_chk #(
    .PORTS_BUILT(PORTS_BUILT)
) u_chk (
    .clk          (clk),
    .rst          (rst),
    .idle_time    (idle_time),
    .rtr_idle     (rtr_idle),
    .asleep       (asleep),
    .clk_en       (clk_en),
    .state        (state_q),
    .in_sleep_req (in_sleep_req),
    .in_sleep_ack (in_sleep_ack),
    .in_wake      (in_wake),
    .out_sleep_ack(out_sleep_ack),
    .out_valid    (out_valid)
);
