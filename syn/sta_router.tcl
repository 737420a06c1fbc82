# OpenSTA on the synthesized bsn_router netlist at the slow corner: worst setup path and slack.
# Environment: LIB_FILES (slow-corner liberty files), NETLIST, SDC_FILE.
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design bsn_router_synth_top
read_sdc $::env(SDC_FILE)
# Before placement the reset net is one unbuffered net to every control flop; its buffer tree is
# built at placement, so the pre-placement timing covers the data pins only.
set_false_path -from [get_ports rst]
report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
