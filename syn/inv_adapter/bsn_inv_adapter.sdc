# Timing constraints of one asynchronous invalidation-port
# bsn_axi_adapter (wrapper bsn_inv_adapter_synth_top), ASAP7 units (ps). The
# adapter runs manager-to-tile with the clocks reversed: its agent side (ni_*) is the
# invalidation NI's manager port on noc_clk at 625 MHz, the noc_clk side of the unit, and its
# NI side (tile_*) the tile's port on the tile's clock, an asynchronous initiator's agent clock
# at 400 MHz. The ni_* side faces the invalidation NI's registers and the tile side the tile's
# registers, so the input and output delays, 20 percent of the period of each port's clock,
# leave the adapter and its neighbour each their share of the cycle.
current_design bsn_inv_adapter_synth_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period  1600
set tile_period 2500

create_clock -name noc_clk  -period $clk_period  [get_ports noc_clk]
create_clock -name tile_clk -period $tile_period [get_ports tile_clk]

# Port environment. Every input but the clocks is driven by a BUFx2_ASAP7_75t_R and every output
# drives 3.898 fF (ABC_LOAD_IN_FF, the load the platform's flow maps for). Minimum delays: an
# input changes at the earliest 30 ps after its clock edge, the clock-to-Q of
# DFFHQNx1_ASAP7_75t_R at the fast corner (29.7 ps, RVT FF liberty) with no wire; an output must
# hold 10 ps past the edge, that flop's hold time at the fast corner (8.8 ps) rounded up.
set in_min  30
set out_min -10
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [delete_from_list [all_inputs] [get_ports {noc_clk tile_clk}]]
set_load 3.898 [all_outputs]

set ni_in    [get_ports -filter "direction == input" ni_*]
set ni_out   [get_ports -filter "direction == output" ni_*]
set tile_in  [delete_from_list [get_ports -filter "direction == input" tile_*] \
                  [get_ports {tile_clk tile_rst}]]
set tile_out [get_ports -filter "direction == output" tile_*]

set_input_delay  -max [expr {$clk_period * 0.2}]  -clock noc_clk  $ni_in
set_input_delay  -min $in_min                     -clock noc_clk  $ni_in
set_output_delay -max [expr {$clk_period * 0.2}]  -clock noc_clk  $ni_out
set_output_delay -min $out_min                    -clock noc_clk  $ni_out
set_input_delay  -max [expr {$tile_period * 0.2}] -clock tile_clk $tile_in
set_input_delay  -min $in_min                     -clock tile_clk $tile_in
set_output_delay -max [expr {$tile_period * 0.2}] -clock tile_clk $tile_out
set_output_delay -min $out_min                    -clock tile_clk $tile_out

# Clock crossing: the two clocks have no phase relation, and every path between them runs
# through the gray-pointer asynchronous FIFOs of bsn_axi_cdc (one per channel): the gray pointers
# into their two-flop synchronizers, and the FIFO array (written on one clock) into the read-side
# output register, whose entry was written at least two read-clock cycles before it is selected.
# A setup check between unrelated edges means nothing there, so the clocks are asynchronous
# groups. syn/sta.tcl checks those same paths against one noc_clk period.
set_clock_groups -asynchronous -name noc_tile_async -group noc_clk -group tile_clk

# Reset: before placement each reset is one unbuffered net to every control flop of its domain
# (its buffer tree is built at placement), so its pre-placement delay means nothing. These
# constraints are for the pre-placement timing of make synth; a layout run must time the resets
# instead (without this exception, once the buffer trees exist).
set_false_path -from [get_ports {noc_rst tile_rst}]
