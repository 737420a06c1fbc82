# OpenROAD flow settings for the layout of the edge-pair invalidation NI with its tile link
# multiplexer: bsn_inv_ni and bsn_tile_link_mux (wrapper bsn_ep_inv_ni_top) at node (0, 0),
# 64-bit flits, 2-flit VCs. The three edge-pair tiles' differ only in node.
# syn/pnr.sh passes REPO (the repository root), VERILOG_FILES (files.f expanded) and NUM_CORES.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_ep_inv_ni_top
export DESIGN_NICKNAME     = bsn_ep_inv_ni

export SDC_FILE            = $(REPO)/syn/pnr/inv_ni/bsn_ep_inv_ni.sdc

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
