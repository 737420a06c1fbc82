rtl/regs/bsn_regs_pkg.sv
rtl/regs/bsn_err_log.sv
rtl/regs/bsn_cong_readout.sv
rtl/regs/bsn_qos_regs.sv
rtl/regs/bsn_ras_log.sv
rtl/regs/bsn_ras_regs.sv
rtl/regs/bsn_pm_regs.sv
rtl/regs/bsn_fault_regs.sv
rtl/regs/bsn_mcast_regs.sv
rtl/regs/bsn_regblock.sv
