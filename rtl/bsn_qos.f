-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
rtl/qos/bsn_qos_gate.sv
rtl/qos/bsn_qos_tok_cmp.sv
rtl/qos/bsn_qos_bucket.sv
rtl/qos/bsn_qos_outst.sv
rtl/qos/bsn_qos_amo_ids.sv
rtl/qos/bsn_qos_urg.sv
rtl/qos/bsn_qos_sat_cnt.sv
rtl/qos/bsn_qos_counters.sv
rtl/qos/bsn_qos_commit.sv
rtl/qos/bsn_qos_cdc.sv
rtl/qos/bsn_qos_regulator.sv
