# Timing constraints of the layout of the edge-pair synchronous bsn_axi_adapter (wrapper
# bsn_ep_adapter_sync_top), ASAP7 units (ps). One clock, noc_clk at 625 MHz, on both AXI ports.
# The agent side faces the QoS regulator's registers and the NI side the initiator NI's input
# FIFOs, so 20 percent of the period on every port leaves the adapter and its neighbour each
# their share of the cycle. The reset input comes from the register of the domain's reset
# synchronizer (bsn_rst_sync) and is timed like any other input: no exception is needed once
# placement has built its buffer tree.
current_design bsn_ep_adapter_sync_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

set_input_delay  $io_delay -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock noc_clk [all_outputs]
