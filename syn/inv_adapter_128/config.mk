# OpenROAD flow settings for the synthesis of the edge-pair invalidation-port adapter of the
# 128-bit tile (initiator 1): bsn_axi_adapter 64 to 128 bits (upsizer), synchronous, on noc_clk,
# AXI ID 1 bit. Not in synth.sh's default units: run `bash syn/synth.sh inv_adapter_128`.
# syn/synth.sh passes REPO (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_ep_inv_adapter_sync_top
export DESIGN_NICKNAME     = bsn_inv_adapter_128

export SDC_FILE            = $(REPO)/syn/inv_adapter_128/bsn_inv_adapter_sync.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
