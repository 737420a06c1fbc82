# OpenROAD flow settings for the synthesis of the edge-pair invalidation-port adapter of the
# 32-bit tile (initiator 2): bsn_axi_adapter 64 to 32 bits (downsizer on noc_clk), asynchronous
# FIFOs to the tile's clock (2.5 ns), the clocks reversed, AXI ID 1 bit; constraints as
# inv_adapter. Not in synth.sh's default units: run `bash syn/synth.sh inv_adapter_32`.
# syn/synth.sh passes REPO (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_inv_adapter_synth_top
export DESIGN_NICKNAME     = bsn_inv_adapter_32
export VERILOG_TOP_PARAMS  = AGENT_W 64 TILE_W 32

export SDC_FILE            = $(REPO)/syn/inv_adapter/bsn_inv_adapter.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
