# OpenROAD flow settings for the layout of the edge-pair register block: bsn_regblock
# (wrapper bsn_ep_regblock_top), 3 initiators, 1 target, 2 x 2 mesh.
# syn/pnr.sh passes REPO (the repository root), VERILOG_FILES (files.f expanded) and NUM_CORES.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_ep_regblock_top
export DESIGN_NICKNAME     = bsn_ep_regblock
export SDC_FILE            = $(REPO)/syn/pnr/regblock/bsn_ep_regblock.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =

# Floorplan: core sized from the synthesized area at 35 percent, which leaves room for the
# buffers of timing repair (about 3,500 hold buffers on its input registers) and for routing.
export CORE_UTILIZATION    = 35
export PLACE_DENSITY       = 0.60

# Timing repair's buffer limit (syn/pnr/repair_limit.tcl).
export PRE_CTS_TCL         = $(REPO)/syn/pnr/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO)/syn/pnr/repair_limit.tcl
