# OpenROAD flow settings for the synthesis of one bsn_ini_ni at server-mesh parameters (the
# 128-bit initiator at node (0, 1), with its 64-entry reorder buffer). The reorder buffer's data
# RAM (1024 x 130) maps to the platform's 1R1W register-file macros through the ASAP7 RAM wrapper.
# syn/synth.sh passes REPO (the repository root) and VERILOG_FILES (files.f expanded).
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_ini_ni_synth_top
export DESIGN_NICKNAME     = bsn_ini_ni

export SDC_FILE            = $(REPO)/syn/ini_ni/bsn_ini_ni.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
# The reorder buffer stays one level of hierarchy, so the area report gives its share.
export SYNTH_KEEP_MODULES  = bsn_rob$$bsn_ini_ni_synth_top.u_ini_ni.u_rob
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =
