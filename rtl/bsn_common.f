rtl/common/bsn_sync_2ff.sv
rtl/common/bsn_async_or.sv
rtl/common/bsn_clk_gate.sv
rtl/common/bsn_rst_sync.sv
rtl/common/bsn_hs_sync.sv
rtl/common/bsn_async_fifo.sv
rtl/common/bsn_fifo.sv
rtl/common/bsn_skid_buf.sv
rtl/common/bsn_arb_prio.sv
rtl/common/bsn_arb_rr.sv
rtl/common/bsn_arb_2class.sv
rtl/common/bsn_credit_cnt.sv
rtl/common/bsn_err_event.sv
rtl/common/bsn_pm_nbr.sv
rtl/common/bsn_ram_1p.sv
rtl/common/bsn_ram_1r1w.sv
