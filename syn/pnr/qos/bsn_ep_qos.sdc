# Timing constraints of the layout of one edge-pair bsn_qos_regulator (wrapper bsn_qos_synth_top),
# ASAP7 units (ps). The agent clock at 1.6 ns, the worst case: on a synchronous port the regulator
# runs at noc_clk (625 MHz); on an asynchronous one agent_clk is 400 MHz. apb_clk at 100 MHz on the
# configuration port. The up side faces the initiator's flat port, the dn side the width and clock
# adapter; the input and output delays, 20 percent of the period of each port's clock, leave the
# regulator and its neighbour each their share of the cycle. AxVALID and AxREADY pass through the
# regulator combinationally (up to dn and back), so those paths take both delays.
current_design bsn_qos_synth_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period 1600
set apb_period 10000

create_clock -name agent_clk -period $clk_period [get_ports agent_clk]
create_clock -name apb_clk   -period $apb_period [get_ports apb_clk]

set agent_in  [get_ports -filter "direction == input" {up_* dn_*}]
set agent_out [get_ports -filter "direction == output" {up_* dn_*}]
set apb_in    [get_ports -filter "direction == input" cfg_*]
set apb_out   [get_ports -filter "direction == output" cfg_*]

set_input_delay  [expr {$clk_period * 0.2}] -clock agent_clk $agent_in
set_output_delay [expr {$clk_period * 0.2}] -clock agent_clk $agent_out
set_input_delay  [expr {$apb_period * 0.2}] -clock apb_clk   $apb_in
set_output_delay [expr {$apb_period * 0.2}] -clock apb_clk   $apb_out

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
set_input_delay  [expr {$clk_period * 0.2}] -clock agent_clk [get_ports agent_rst]
set_input_delay  [expr {$apb_period * 0.2}] -clock apb_clk   [get_ports apb_rst]
