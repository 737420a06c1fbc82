-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
rtl/ni/bsn_ini_decode.sv
rtl/ni/bsn_ini_id_trk.sv
rtl/ni/bsn_ini_req.sv
rtl/ni/bsn_ini_alloc.sv
rtl/ni/bsn_par_check.sv
rtl/ni/bsn_ni_hdr_check.sv
rtl/ni/bsn_ni_inj.sv
rtl/ni/bsn_ini_mc_unroll.sv
rtl/ni/bsn_ini_inject.sv
rtl/ni/bsn_ini_ni.sv
rtl/ni/bsn_rob_ingress.sv
rtl/ni/bsn_rob_slots.sv
rtl/ni/bsn_rob_beats.sv
rtl/ni/bsn_rob_tmo.sv
rtl/ni/bsn_rob_order.sv
rtl/ni/bsn_rob_rel_r.sv
rtl/ni/bsn_rob_rel_b.sv
rtl/ni/bsn_rob.sv
rtl/ni/bsn_tgt_pkg.sv
rtl/ni/bsn_tgt_rsp_pkg.sv
rtl/ni/bsn_tgt_eject.sv
rtl/ni/bsn_tgt_excl.sv
rtl/ni/bsn_tgt_trk.sv
rtl/ni/bsn_tgt_excl_io.sv
rtl/ni/bsn_tgt_wdb.sv
rtl/ni/bsn_tgt_rsp_crd.sv
rtl/ni/bsn_tgt_rsp_lane.sv
rtl/ni/bsn_tgt_rsp.sv
rtl/ni/bsn_tgt_amo_alu.sv
rtl/ni/bsn_tgt_amo.sv
rtl/ni/bsn_tgt_ni.sv
rtl/ni/bsn_inv_ni.sv
