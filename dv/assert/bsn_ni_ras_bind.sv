// Binds the error-injection checker into every instance of bsn_ni_inj (both NIs).
// Included in a build through dv/assert/bsn_ni_ras_chk.f.
bind bsn_ni_inj bsn_ni_inj_chk #(.PAR_N(PAR_N)) u_chk (.*);
