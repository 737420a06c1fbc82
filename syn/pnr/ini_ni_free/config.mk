# Synthesis settings (PNR_STEP=synth syn/pnr.sh ini_ni_free) of the gate-level variant of the
# edge-pair initiator NI wrapper: node coordinates and initiator index are inputs, so the netlist
# serves all three initiator NIs of the mixed-level gate check (syn/pnr_gate.sh GATE_UNIT=ini_ni).
# Otherwise the settings of syn/pnr/ini_ni (its SDC). Not a layout unit.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_ep_ini_ni_top
export DESIGN_NICKNAME     = bsn_ep_ini_ni
export SDC_FILE            = $(REPO)/syn/pnr/ini_ni/bsn_ep_ini_ni.sdc

# Arrays over 4,096 bits map to the platform's 1R1W register-file macros through the ASAP7
# RAM wrapper.
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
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
