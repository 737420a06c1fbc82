# OpenROAD flow settings for the synthesis of the server-mesh width and clock adapter of a 64-bit
# initiator: bsn_axi_adapter 64 to 128 bits (upsizer on agent_clk), asynchronous (agent_clk and
# noc_clk). Wrapper and constraints: syn/adapter/, shared with adapter_128. syn/synth.sh passes
# REPO (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_adapter_synth_top
export DESIGN_NICKNAME     = bsn_adapter_64
export VERILOG_TOP_PARAMS  = AGENT_W 64

export SDC_FILE            = $(REPO)/syn/adapter/bsn_adapter.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
