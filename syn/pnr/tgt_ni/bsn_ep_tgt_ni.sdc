# Timing constraints of the layout of the edge-pair target NI (wrapper bsn_ep_tgt_ni_top),
# ASAP7 units (ps). noc_clk at 625 MHz.
# The links face the local router's registers and the AXI manager port faces the memory
# subordinate, assumed to launch from and capture into its own registers, so 20 percent of the
# period on every port leaves the NI and its neighbour each their share of the cycle.
# The reset input comes from the register of the domain's reset synchronizer (bsn_rst_sync) and
# is timed like any other input: no exception is needed once placement has built its buffer tree.
current_design bsn_ep_tgt_ni_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

set_input_delay  $io_delay -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock noc_clk [all_outputs]
