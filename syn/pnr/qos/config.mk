# OpenROAD flow settings for the layout of one edge-pair QoS regulator: bsn_qos_regulator
# (wrapper bsn_qos_synth_top of make synth) at the widest edge-pair initiator, 128 bits, AXI ID
# 4 bits, on noc_clk as a synchronous initiator's regulator runs. The other two differ only in
# the width of the data they pass through (64 bits on noc_clk; 32 bits on the slower agent_clk).
# syn/pnr.sh passes REPO (the repository root), VERILOG_FILES (files.f expanded) and NUM_CORES.
export PLATFORM            = asap7
export DESIGN_NAME         = bsn_qos_synth_top
export DESIGN_NICKNAME     = bsn_ep_qos
export VERILOG_TOP_PARAMS  = DATA_W 128 ID_W 4
export SDC_FILE            = $(REPO)/syn/pnr/qos/bsn_ep_qos.sdc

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
