# OpenROAD flow settings for the synthesis of the register block (bsn_regblock) at server-mesh
# parameters: APB4 and the QoS regulator ports on apb_clk; error log, low-class cap, congestion
# base and congestion values on noc_clk. syn/synth.sh passes REPO
# (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_regblock_synth_top
export DESIGN_NICKNAME     = bsn_regblock

export SDC_FILE            = $(REPO)/syn/regblock/bsn_regblock.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
