# Timing constraints of the layout of one edge-pair bsn_qos_regulator (wrapper bsn_qos_synth_top),
# ASAP7 units (ps). The agent clock at 1.6 ns, the worst case: on a synchronous port the regulator
# runs at noc_clk (625 MHz); on an asynchronous one agent_clk is 400 MHz. apb_clk at 100 MHz on
# the configuration port, whose neighbour is the register block's registers (20 percent in and
# out).
current_design bsn_qos_synth_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period 1600
set apb_period 10000

create_clock -name agent_clk -period $clk_period [get_ports agent_clk]
create_clock -name apb_clk   -period $apb_period [get_ports apb_clk]

# Port budgets (fractions of the agent clock period). The up side faces the initiator's flat port
# (the SoC's registers): 20 percent in and out. AxVALID, AxREADY and the W, B and R channels pass
# through the regulator combinationally (bsn_qos_gate: dn_valid = up_valid && gate_open, with
# gate_open from this cycle's token compare of AxLEN and AxSIZE; up_ready = dn_ready &&
# gate_open), so along each such path the SoC, the regulator and its dn neighbour (the width and
# clock adapter, or the initiator NI where the adapter is wires) share one cycle, and each
# output delay here plus the neighbour's input delay is the whole cycle:
#   AW and AR VALID, up to dn: SoC 20, regulator 40, neighbour 40 percent: dn_awvalid and
#     dn_arvalid carry a 40 percent output delay, the neighbour a 60 percent input delay;
#   every other signal up to dn: SoC 20, regulator 30, neighbour 50 percent: 50 percent output
#     delay here, 50 percent input delay at the neighbour;
#   every signal dn to up (READY of AW, W, AR; B and R): neighbour 50, regulator 30, SoC 20
#     percent: 50 percent input delay on dn here, 50 percent output delay at the neighbour.
# A path that starts at a register of the regulator has the cycle less the output delay.
set up_share   0.2
set vld_out    0.4
set fwd_out    0.5
set bwd_in     0.5

# Port environment. Every input but the clocks is driven by a BUFx2_ASAP7_75t_R and every output
# drives 3.898 fF (ABC_LOAD_IN_FF, the load the platform's flow maps for). Minimum delays: an
# input changes at the earliest 30 ps after its clock edge, the clock-to-Q of
# DFFHQNx1_ASAP7_75t_R at the fast corner (29.7 ps, RVT FF liberty) with no wire; an output must
# hold 10 ps past the edge, that flop's hold time at the fast corner (8.8 ps) rounded up.
set in_min  30
set out_min -10
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [delete_from_list [all_inputs] [get_ports {agent_clk apb_clk}]]
set_load 3.898 [all_outputs]

set up_in   [get_ports -filter "direction == input" up_*]
set up_out  [get_ports -filter "direction == output" up_*]
set dn_vld  [get_ports {dn_awvalid dn_arvalid}]
set dn_fwd  [delete_from_list [get_ports -filter "direction == output" dn_*] $dn_vld]
set dn_bwd  [get_ports -filter "direction == input" dn_*]
set apb_in  [get_ports -filter "direction == input" cfg_*]
set apb_out [get_ports -filter "direction == output" cfg_*]

set_input_delay  -max [expr {$clk_period * $up_share}] -clock agent_clk $up_in
set_input_delay  -min $in_min                          -clock agent_clk $up_in
set_output_delay -max [expr {$clk_period * $up_share}] -clock agent_clk $up_out
set_output_delay -min $out_min                         -clock agent_clk $up_out
set_output_delay -max [expr {$clk_period * $vld_out}]  -clock agent_clk $dn_vld
set_output_delay -min $out_min                         -clock agent_clk $dn_vld
set_output_delay -max [expr {$clk_period * $fwd_out}]  -clock agent_clk $dn_fwd
set_output_delay -min $out_min                         -clock agent_clk $dn_fwd
set_input_delay  -max [expr {$clk_period * $bwd_in}]   -clock agent_clk $dn_bwd
set_input_delay  -min $in_min                          -clock agent_clk $dn_bwd
set_input_delay  -max [expr {$apb_period * 0.2}]       -clock apb_clk   $apb_in
set_input_delay  -min $in_min                          -clock apb_clk   $apb_in
set_output_delay -max [expr {$apb_period * 0.2}]       -clock apb_clk   $apb_out
set_output_delay -min $out_min                         -clock apb_clk   $apb_out

# Clock crossing: the two clocks have no phase relation, and every path between them runs
# through the two handshake bundle synchronizers (bsn_hs_sync: command word to the agent domain,
# status snapshot to apb_clk): the request and acknowledge levels into their two-flop
# synchronizers, and the word, held stable in its source register from before the request until
# the acknowledge, into its destination register. A setup check between unrelated edges means
# nothing there, so the clocks are asynchronous groups. syn/pnr_check.tcl checks those same paths
# against one agent_clk period.
set_clock_groups -asynchronous -name apb_agent_async -group apb_clk -group agent_clk

# Resets: each comes from the register of its domain's reset synchronizer (bsn_rst_sync) and is
# timed like any other input of its domain: no exception is needed once placement has built its
# buffer tree.
set_input_delay  -max [expr {$clk_period * 0.2}] -clock agent_clk [get_ports agent_rst]
set_input_delay  -min $in_min                    -clock agent_clk [get_ports agent_rst]
set_input_delay  -max [expr {$apb_period * 0.2}] -clock apb_clk   [get_ports apb_rst]
set_input_delay  -min $in_min                    -clock apb_clk   [get_ports apb_rst]
