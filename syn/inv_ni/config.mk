# OpenROAD flow settings for the synthesis of one bsn_inv_ni with its bsn_tile_link_mux at
# server-mesh parameters (a core-cluster tile at node (1, 1): 128-bit flits, 4-flit VCs, four
# outstanding writes, a 16-beat write data buffer in flops). syn/synth.sh passes REPO (the
# repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_inv_ni_synth_top
export DESIGN_NICKNAME     = bsn_inv_ni

export SDC_FILE            = $(REPO)/syn/inv_ni/bsn_inv_ni.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
