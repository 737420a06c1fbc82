# Timing constraints of the layout of the edge-pair initiator NI (wrapper bsn_ep_ini_ni_top),
# ASAP7 units (ps). noc_clk at 625 MHz.
# The links, the stall and the register block's settings face registers of the tile link
# multiplexer, the router and the register block: 20 percent of the period in and out. The reset
# input comes from the register of the domain's reset synchronizer (bsn_rst_sync) and is timed
# like any other input: no exception is needed once placement has built its buffer tree.
current_design bsn_ep_ini_ni_top

set clk_period 1600
set io_delay   [expr {$clk_period * 0.2}]

create_clock -name noc_clk -period $clk_period [get_ports clk]

# AXI port budgets (fractions of the period). The unit stands for all three edge-pair initiator
# NIs; initiator 0's adapter (64 bits, synchronous) is wires, so this port faces the QoS
# regulator, through which AxVALID, AxREADY and the W, B and R channels pass combinationally from
# the SoC port (bsn_qos_gate: dn_valid = up_valid && gate_open). Along each such path the SoC,
# the regulator and this NI share one cycle, and the regulator's output delay plus the input
# delay here is the whole cycle (the regulator's SDC gives the other half):
#   AW and AR VALID: SoC 20, regulator 40, NI 40 percent: 60 percent input delay here;
#   every other AXI input: SoC 20, regulator 30, NI 50 percent: 50 percent input delay;
#   every AXI output (READY of AW, W, AR; B and R): NI 50, regulator 30, SoC 20 percent: 50
#     percent output delay here.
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
    [delete_from_list [all_inputs] [get_ports {clk}]]
set_load 3.898 [all_outputs]

set axi_vld   [get_ports {axi_awvalid axi_arvalid}]
set axi_in    [delete_from_list [get_ports -filter "direction == input" axi_*] $axi_vld]
set axi_out   [get_ports -filter "direction == output" axi_*]
set other_in  [delete_from_list [all_inputs] \
                   [concat [get_ports clk] [get_ports -filter "direction == input" axi_*]]]
set other_out [delete_from_list [all_outputs] $axi_out]

set_input_delay  -max [expr {$clk_period * $vld_in}]  -clock noc_clk $axi_vld
set_input_delay  -min $in_min                         -clock noc_clk $axi_vld
set_input_delay  -max [expr {$clk_period * $fwd_in}]  -clock noc_clk $axi_in
set_input_delay  -min $in_min                         -clock noc_clk $axi_in
set_output_delay -max [expr {$clk_period * $bwd_out}] -clock noc_clk $axi_out
set_output_delay -min $out_min                        -clock noc_clk $axi_out
set_input_delay  -max $io_delay                       -clock noc_clk $other_in
set_input_delay  -min $in_min                         -clock noc_clk $other_in
set_output_delay -max $io_delay                       -clock noc_clk $other_out
set_output_delay -min $out_min                        -clock noc_clk $other_out
