# Timing constraints of one bsn_regblock (wrapper bsn_regblock_synth_top), ASAP7 units
# (ps). apb_clk at 100 MHz on the APB4 port, the QoS regulator ports, the interrupt and the
# noc_clk request; noc_clk at 625 MHz on every other port: the decode-error events, the low-class
# cap, the congestion base and values, the error-protection events and settings, the clock-gating
# and Q-Channel settings and status, the node bypass request, map and configuration and the
# multicast group sets. Each neighbour is a register of the NIs, routers, regulators, Q-Channel
# controller or the SoC (the noc_clk request, an apb_clk register, reaches the asynchronous
# qactive, which the SoC synchronizes), so the input and output delays, 20 percent of the period
# of each port's clock, leave the block and its neighbour each their share of the cycle.
current_design bsn_regblock_synth_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period 1600
set apb_period 10000

create_clock -name noc_clk -period $clk_period [get_ports noc_clk]
create_clock -name apb_clk -period $apb_period [get_ports apb_clk]

# Port environment. Every input but the clocks is driven by a BUFx2_ASAP7_75t_R and every output
# drives 3.898 fF (ABC_LOAD_IN_FF, the load the platform's flow maps for). Minimum delays: an
# input changes at the earliest 30 ps after its clock edge, the clock-to-Q of
# DFFHQNx1_ASAP7_75t_R at the fast corner (29.7 ps, RVT FF liberty) with no wire; an output must
# hold 10 ps past the edge, that flop's hold time at the fast corner (8.8 ps) rounded up.
set in_min  30
set out_min -10
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [delete_from_list [all_inputs] [get_ports {noc_clk apb_clk}]]
set_load 3.898 [all_outputs]

# The apb_clk ports by name; every other port but the clocks and resets is on noc_clk.
set apb_in  [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot* qos_commit_ready*
                        qos_clear_ready* qos_snap_valid* qos_snap*}]
set apb_out [get_ports {prdata* pready pslverr irq noc_clk_req qos_cfg* qos_commit_valid*
                         qos_clear_valid*}]
set noc_in  [delete_from_list [all_inputs] \
                 [concat $apb_in [get_ports {noc_clk apb_clk noc_rst apb_rst}]]]
set noc_out [delete_from_list [all_outputs] $apb_out]

set_input_delay  -max [expr {$apb_period * 0.2}] -clock apb_clk $apb_in
set_input_delay  -min $in_min                    -clock apb_clk $apb_in
set_output_delay -max [expr {$apb_period * 0.2}] -clock apb_clk $apb_out
set_output_delay -min $out_min                   -clock apb_clk $apb_out
set_input_delay  -max [expr {$clk_period * 0.2}] -clock noc_clk $noc_in
set_input_delay  -min $in_min                    -clock noc_clk $noc_in
set_output_delay -max [expr {$clk_period * 0.2}] -clock noc_clk $noc_out
set_output_delay -min $out_min                   -clock noc_clk $noc_out

# Clock crossing: the two clocks have no phase relation, and every path between them runs
# through the handshake bundle synchronizers (bsn_hs_sync: error-log and congestion snapshots to
# apb_clk, control word to noc_clk): the request and acknowledge levels into their two-flop
# synchronizers, and the word, held stable in its source register from before the request until
# the acknowledge, into its destination register. A setup check between unrelated edges means
# nothing there, so the clocks are asynchronous groups. syn/sta.tcl checks those same paths
# against one noc_clk period.
set_clock_groups -asynchronous -name apb_noc_async -group apb_clk -group noc_clk

# Reset: before placement each reset is one unbuffered net to every control flop of its domain
# (its buffer tree is built at placement), so its pre-placement delay means nothing. These
# constraints are for the pre-placement timing of make synth; a layout run must time the resets
# instead (without this exception, once the buffer trees exist).
set_false_path -from [get_ports {apb_rst noc_rst}]
