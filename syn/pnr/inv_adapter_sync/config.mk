# OpenROAD flow settings for the layout of the edge-pair invalidation-port adapter of the
# 128-bit tile (initiator 1): bsn_axi_adapter (wrapper bsn_ep_inv_adapter_sync_top) 64 to 128
# bits, an upsizer, synchronous on noc_clk, AXI ID 1 bit. The 64-bit tile's (initiator 0: no
# width or clock conversion) has no logic of its own.
# syn/pnr.sh passes REPO (the repository root), VERILOG_FILES (files.f expanded) and NUM_CORES.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_ep_inv_adapter_sync_top
export DESIGN_NICKNAME     = bsn_ep_inv_adapter_sync

export SDC_FILE            = $(REPO)/syn/pnr/inv_adapter_sync/bsn_ep_inv_adapter_sync.sdc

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
