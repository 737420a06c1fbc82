# OpenROAD flow settings for the layout of the edge-pair asynchronous width and clock
# adapter: bsn_axi_adapter (wrapper bsn_adapter_synth_top of make synth) of initiator 2, 32-bit
# AXI on agent_clk upsized to the 64-bit flit width on noc_clk, AXI ID 4 bits.
# syn/pnr.sh passes REPO (the repository root), VERILOG_FILES (files.f expanded) and NUM_CORES.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_adapter_synth_top
export DESIGN_NICKNAME     = bsn_ep_adapter
export VERILOG_TOP_PARAMS  = AGENT_W 32 NI_W 64 ID_W 4
export SDC_FILE            = $(REPO)/syn/pnr/adapter/bsn_ep_adapter.sdc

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
