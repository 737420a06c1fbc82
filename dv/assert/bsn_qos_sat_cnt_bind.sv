// Binds the saturating-counter checker into every bsn_qos_sat_cnt. Included in a build through
// dv/assert/bsn_qos_chk.f.
bind bsn_qos_sat_cnt bsn_qos_sat_cnt_chk #(
    .CNT_W(CNT_W),
    .INC_W(INC_W)
) u_chk (.*);
