# Timing constraints of one bsn_inv_ni with its tile link multiplexer (synthesis wrapper
# bsn_inv_ni_synth_top), ASAP7 units (ps). noc_clk at 625 MHz. The local link faces the router's
# registers (through the node-bypass multiplexer's gates), the initiator NI's link its output and
# credit registers, and the AXI port the width and clock adapter's registers, so the input and
# output delays leave each side its share of the cycle.
current_design bsn_inv_ni_synth_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

set_input_delay  $io_delay -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock noc_clk [all_outputs]

# Reset: before placement the reset is one unbuffered net to every control flop (its buffer tree
# is built at placement), so its pre-placement delay means nothing. These constraints are for the
# pre-placement timing of make synth; a layout run must time the reset instead (without this
# exception, once the buffer tree exists).
set_false_path -from [get_ports rst]
