-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
rtl/adapter/bsn_axi_addr_step.sv
rtl/adapter/bsn_axi_resp_trk.sv
rtl/adapter/bsn_axi_burst_split.sv
rtl/adapter/bsn_axi_upsizer.sv
rtl/adapter/bsn_axi_downsizer.sv
rtl/adapter/bsn_axi_cdc.sv
rtl/adapter/bsn_axi_adapter.sv
