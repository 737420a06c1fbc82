# Timing constraints of one asynchronous bsn_axi_adapter for the edge-pair 128-bit port (wrapper
# bsn_adapter_synth_top), ASAP7 units (ps). agent_clk (agent_*) and noc_clk (ni_*) both at 625
# MHz, since edge-pair runs that port and its downsizer on noc_clk. The NI side faces the
# initiator NI's input FIFOs and output registers: 20 percent in and out of the noc_clk period.
current_design bsn_adapter_synth_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period   1600
set agent_period 1600

create_clock -name noc_clk   -period $clk_period   [get_ports noc_clk]
create_clock -name agent_clk -period $agent_period [get_ports agent_clk]

# Agent-side budgets (fractions of the agent clock period): the neighbour is the QoS regulator,
# through which AxVALID, AxREADY and the W, B and R channels pass combinationally from the SoC
# port (bsn_qos_gate: dn_valid = up_valid && gate_open). Along each such path the SoC, the
# regulator and this adapter share one cycle, and the regulator's output delay plus the input
# delay here is the whole cycle (the regulator's SDC gives the other half):
#   AW and AR VALID: SoC 20, regulator 40, adapter 40 percent: 60 percent input delay here;
#   every other input: SoC 20, regulator 30, adapter 50 percent: 50 percent input delay;
#   every output (READY of AW, W, AR; B and R): adapter 50, regulator 30, SoC 20 percent: 50
#     percent output delay here, 50 percent input delay at the regulator's dn side.
set vld_in  0.6
set fwd_in  0.5
set bwd_out 0.5

# Port environment. Every input but the clocks is driven by a BUFx2_ASAP7_75t_R and every output
# drives 3.898 fF (ABC_LOAD_IN_FF, the load the platform's flow maps for). Minimum delays: an
# input changes at the earliest 30 ps after its clock edge, the clock-to-Q of
# DFFHQNx1_ASAP7_75t_R at the fast corner (29.7 ps, RVT FF liberty) with no wire; an output must
# hold 10 ps past the edge, that flop's hold time at the fast corner (8.8 ps) rounded up.
set in_min  30
set out_min -10
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [delete_from_list [all_inputs] [get_ports {agent_clk noc_clk}]]
set_load 3.898 [all_outputs]

set agent_vld [get_ports {agent_awvalid agent_arvalid}]
set agent_in  [delete_from_list [get_ports -filter "direction == input" \
                                   {agent_a* agent_w* agent_bready agent_rready}] $agent_vld]
set agent_out [get_ports -filter "direction == output" agent_*]
set ni_in     [get_ports -filter "direction == input" ni_*]
set ni_out    [get_ports -filter "direction == output" ni_*]

set_input_delay  -max [expr {$agent_period * $vld_in}]  -clock agent_clk $agent_vld
set_input_delay  -min $in_min                           -clock agent_clk $agent_vld
set_input_delay  -max [expr {$agent_period * $fwd_in}]  -clock agent_clk $agent_in
set_input_delay  -min $in_min                           -clock agent_clk $agent_in
set_output_delay -max [expr {$agent_period * $bwd_out}] -clock agent_clk $agent_out
set_output_delay -min $out_min                          -clock agent_clk $agent_out
set_input_delay  -max [expr {$clk_period * 0.2}]        -clock noc_clk   $ni_in
set_input_delay  -min $in_min                           -clock noc_clk   $ni_in
set_output_delay -max [expr {$clk_period * 0.2}]        -clock noc_clk   $ni_out
set_output_delay -min $out_min                          -clock noc_clk   $ni_out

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
