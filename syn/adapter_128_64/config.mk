# OpenROAD flow settings for the synthesis of the edge-pair width adapter of its 128-bit
# initiator: bsn_axi_adapter 128 to 64 bits (downsizer on agent_clk), timed with the shared
# wrapper (server-mesh IDs, asynchronous crossing) and both clocks at 1.6 ns, since edge-pair runs
# that port on noc_clk. Not in synth.sh's default units: run `bash syn/synth.sh adapter_128_64`.
# syn/synth.sh passes REPO (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_adapter_synth_top
export DESIGN_NICKNAME     = bsn_adapter_128_64
export VERILOG_TOP_PARAMS  = AGENT_W 128 NI_W 64

export SDC_FILE            = $(REPO)/syn/adapter_128_64/bsn_adapter.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
