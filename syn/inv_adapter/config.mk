# OpenROAD flow settings for the synthesis of the server-mesh invalidation-port width and clock
# adapter of a 128-bit core-cluster tile: bsn_axi_adapter 128 to 128 bits (no width conversion),
# asynchronous, the clocks reversed: agent side on noc_clk (the invalidation NI, 1.6 ns), NI
# side on the tile's clock (2.5 ns), AXI ID 1 bit. syn/synth.sh passes REPO (the repository
# root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_inv_adapter_synth_top
export DESIGN_NICKNAME     = bsn_inv_adapter
export VERILOG_TOP_PARAMS  = AGENT_W 128 TILE_W 128

export SDC_FILE            = $(REPO)/syn/inv_adapter/bsn_inv_adapter.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
