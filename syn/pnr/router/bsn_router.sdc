# Timing constraints of the layout of one edge-pair router (wrapper bsn_router_synth_top), ASAP7
# units (ps). noc_clk at 625 MHz.
# Port delays, 20 percent of the period on every port: each link input comes from a register (the
# upstream router's link register or the NI) and each output drives a register, so the delays
# leave the router and the other side of the link their share of the cycle and the wire between.
# The reset input comes from the register of the domain's reset synchronizer (bsn_rst_sync) and
# is timed like any other input: no exception is needed once placement has built its buffer tree.
current_design bsn_router_synth_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

set_input_delay  $io_delay -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock noc_clk [all_outputs]
