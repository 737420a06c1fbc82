# Flow hook (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL in each unit's config.mk): timing repair may
# insert buffers up to 80 percent of the design's instances, instead of the
# resizer's default of 20 percent. The port constraints put a minimum input delay of 30 ps (a
# neighbour's clock-to-Q and a short wire) against this unit's propagated clock tree, so a unit
# whose inputs are captured in wide registers (the register block's snapshots and event logs)
# needs a hold buffer on each such input; at the default limit the repair stops with hold
# violations left (RSZ-0060).
rename repair_timing_helper bsn_flow_repair_timing_helper
proc repair_timing_helper { args } {
  bsn_flow_repair_timing_helper {*}$args -max_buffer_percent 80
}
