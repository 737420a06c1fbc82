# Timing constraints of one asynchronous bsn_axi_adapter (synthesis wrapper bsn_adapter_synth_top),
# ASAP7 units (ps), for the edge-pair 128-bit port: agent_clk (agent_*) and noc_clk (ni_*) both
# at 625 MHz, since edge-pair runs that port and its downsizer on noc_clk. The agent side faces
# the QoS regulator's registers and the NI side the initiator NI's input FIFOs, so the input and
# output delays, 20 percent of the period of each port's clock, leave the adapter and its
# neighbour each their share of the cycle.
current_design bsn_adapter_synth_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period   1600
set agent_period 1600

create_clock -name noc_clk   -period $clk_period   [get_ports noc_clk]
create_clock -name agent_clk -period $agent_period [get_ports agent_clk]

set agent_in  [get_ports -filter "direction == input" {agent_a* agent_w* agent_bready agent_rready}]
set agent_out [get_ports -filter "direction == output" agent_*]
set ni_in     [get_ports -filter "direction == input" ni_*]
set ni_out    [get_ports -filter "direction == output" ni_*]

set_input_delay  [expr {$agent_period * 0.2}] -clock agent_clk $agent_in
set_output_delay [expr {$agent_period * 0.2}] -clock agent_clk $agent_out
set_input_delay  [expr {$clk_period * 0.2}]   -clock noc_clk   $ni_in
set_output_delay [expr {$clk_period * 0.2}]   -clock noc_clk   $ni_out
set_input_delay  [expr {$agent_period * 0.2}] -clock agent_clk [get_ports agent_rst]
set_input_delay  [expr {$clk_period * 0.2}]   -clock noc_clk   [get_ports noc_rst]

# Clock crossing: the two clocks have no phase relation, and every path between them runs
# through the gray-pointer asynchronous FIFOs of bsn_axi_cdc (one per channel): the gray pointers
# into their two-flop synchronizers, and the FIFO array (written on one clock) into the read-side
# output register, whose entry was written at least two read-clock cycles before it is selected.
# A setup check between unrelated edges means nothing there, so the clocks are asynchronous
# groups. syn/sta.tcl checks those same paths against one noc_clk period.
set_clock_groups -asynchronous -name agent_noc_async -group agent_clk -group noc_clk

# Reset: before placement each reset is one unbuffered net to every control flop of its domain
# (its buffer tree is built at placement), so its pre-placement delay means nothing. These
# constraints are for the pre-placement timing of make synth; a layout run must time the resets
# instead (without this exception, once the buffer trees exist).
set_false_path -from [get_ports {agent_rst noc_rst}]
