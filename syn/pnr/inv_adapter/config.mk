# OpenROAD flow settings for the layout of the edge-pair invalidation-port adapter of the
# 32-bit tile (initiator 2): bsn_axi_adapter (wrapper bsn_inv_adapter_synth_top) 64 to 32 bits,
# a downsizer on noc_clk with asynchronous FIFOs to the tile's agent_clk, the clocks reversed,
# AXI ID 1 bit.
# syn/pnr.sh passes REPO (the repository root), VERILOG_FILES (files.f expanded) and NUM_CORES.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_inv_adapter_synth_top
export DESIGN_NICKNAME     = bsn_ep_inv_adapter
export VERILOG_TOP_PARAMS  = AGENT_W 64 TILE_W 32

export SDC_FILE            = $(REPO)/syn/pnr/inv_adapter/bsn_ep_inv_adapter.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =

# Floorplan: core sized from the synthesized area at 50 percent, which leaves room for the
# buffers of timing repair and for routing.
export CORE_UTILIZATION    = 50
export PLACE_DENSITY       = 0.60
