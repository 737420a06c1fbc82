# Synthesis settings (PNR_STEP=synth syn/pnr.sh router_free) of bsn_router alone at edge-pair
# parameters, router (0, 0) of the 2 x 2 mesh (PORTS_BUILT 7), wrapper bsn_router_free_top: no
# power manager or clock gate, the congestion base an input, for the mixed-level gate check
# (syn/pnr_gate.sh GATE_UNIT=router). Otherwise the settings of syn/pnr/router. Not a layout unit.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_router_free_top
export DESIGN_NICKNAME     = bsn_ep_router
export VERILOG_TOP_PARAMS  = MESH_X 2 MESH_Y 2 PORTS_BUILT 7 FLIT_W 64 VC_DEPTH 2 SA_AGE_BOUND 16

export SDC_FILE            = $(REPO)/syn/pnr/router_free/bsn_router_free.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export ADDER_MAP_FILE      =

# Floorplan: core sized from the synthesized area at 50 percent, which leaves the router room
# for the buffers of timing repair and the wide link buses.
export CORE_UTILIZATION    = 50
export PLACE_DENSITY       = 0.60
