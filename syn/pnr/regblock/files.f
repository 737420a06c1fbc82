-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
-f rtl/bsn_regs.f
syn/pnr/regblock/bsn_ep_regblock_top.sv
