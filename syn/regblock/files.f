-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
-f rtl/bsn_regs.f
syn/regblock/bsn_regblock_synth_top.sv
