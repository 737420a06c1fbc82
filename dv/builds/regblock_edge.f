-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
-f rtl/bsn_regs.f
-f dv/assert/bsn_common_chk.f
-f dv/assert/bsn_regs_chk.f
+incdir+dv/tb/regblock
dv/tb/regblock/bsn_regblock_tb_if.sv
dv/tb/regblock/bsn_regblock_tb_pkg.sv
dv/tb/common/bsn_tb_clk_pair.sv
dv/tb/regblock/bsn_regblock_tb.sv
--timescale 1ps/1ps
--top-module bsn_regblock_tb
-GNUM_INI=3
-GNUM_TGT=1
-GMESH_X=2
-GMESH_Y=2
-GFLIT_W=64
-GCONFIG_ID=1
-GINV_NODE_MASK=7
