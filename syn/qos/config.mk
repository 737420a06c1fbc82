# OpenROAD flow settings for the synthesis of the QoS regulator (bsn_qos_regulator) of a
# server-mesh 128-bit initiator: AXI4 up and dn ports on the agent clock, timed at 1.6 ns (a
# synchronous port runs the regulator at noc_clk), configuration port on apb_clk. syn/synth.sh
# passes REPO (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_qos_synth_top
export DESIGN_NICKNAME     = bsn_qos

export SDC_FILE            = $(REPO)/syn/qos/bsn_qos.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
