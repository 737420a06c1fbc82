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
