# Timing constraints of one bsn_router (synthesis wrapper bsn_router_synth_top), ASAP7 units (ps).
# noc_clk at 625 MHz. Every link input comes from a register (the upstream output or link
# register, or the NI) and every output drives a register, so the input and output delays leave
# the router each side of the link its share of the cycle.
current_design bsn_router_synth_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

# Gated clock: the router's flops run on the output of its clock gate (u_rtr_cg, the platform's
# integrated clock-gate cell); no generated clock is defined: noc_clk propagates through the ICG
# cell (CLK to GCLK), so the gated flops are timed as noc_clk flops, and the cell's own setup
# check times the enable (a register of the gating controller on the ungated clock).

set_input_delay  $io_delay -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock noc_clk [all_outputs]

# Reset: before placement the reset is one unbuffered net to every control flop (its buffer tree
# is built at placement), so its pre-placement delay means nothing. These constraints are for the
# pre-placement timing of make synth; a layout run must time the reset instead (without this
# exception, once the buffer tree exists).
set_false_path -from [get_ports rst]
