# SDC of the gate-level router variant bsn_router_free_top: that of syn/pnr/router.
# Timing constraints of the layout of one edge-pair router (wrapper bsn_router_synth_top), ASAP7
# units (ps). noc_clk at 625 MHz.
# Port delays, 20 percent of the period on every port: each link input comes from a register (the
# upstream router's link register or the NI) and each output drives a register, so the delays
# leave the router and the other side of the link their share of the cycle and the wire between.
# The reset input comes from the register of the domain's reset synchronizer (bsn_rst_sync) and
# is timed like any other input: no exception is needed once placement has built its buffer tree.
current_design bsn_router_free_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

# Port environment. Every input but the clocks is driven by a BUFx2_ASAP7_75t_R and every output
# drives 3.898 fF (ABC_LOAD_IN_FF, the load the platform's flow maps for). Minimum delays: an
# input changes at the earliest 30 ps after its clock edge, the clock-to-Q of
# DFFHQNx1_ASAP7_75t_R at the fast corner (29.7 ps, RVT FF liberty) with no wire; an output must
# hold 10 ps past the edge, that flop's hold time at the fast corner (8.8 ps) rounded up.
set in_min  30
set out_min -10
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [delete_from_list [all_inputs] [get_ports {clk}]]
set_load 3.898 [all_outputs]

set_input_delay  -max $io_delay -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -min $in_min   -clock noc_clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay -max $io_delay -clock noc_clk [all_outputs]
set_output_delay -min $out_min  -clock noc_clk [all_outputs]
