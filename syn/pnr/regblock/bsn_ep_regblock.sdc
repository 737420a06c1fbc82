# Timing constraints of the layout of the edge-pair bsn_regblock (wrapper bsn_ep_regblock_top),
# ASAP7 units (ps). apb_clk at 100 MHz on the APB4 port, the QoS regulator ports and the interrupt,
# noc_clk at 625 MHz on the decode-error event inputs (from the initiator NIs' registers), the low-
# class cap output (to the target NIs), the congestion base output and the congestion value inputs
# (to and from the routers). The input and output delays, 20 percent of the period of each port's
# clock, leave the block and its neighbour each their share of the cycle.
current_design bsn_ep_regblock_top

# clk_period is the faster clock; the flow also reads it as the delay target of its mapping.
set clk_period 1600
set apb_period 10000

create_clock -name noc_clk -period $clk_period [get_ports noc_clk]
create_clock -name apb_clk -period $apb_period [get_ports apb_clk]

set_input_delay  [expr {$apb_period * 0.2}] -clock apb_clk \
    [get_ports {apb_rst psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_input_delay  [expr {$apb_period * 0.2}] -clock apb_clk \
    [get_ports {qos_commit_ready* qos_clear_ready* qos_snap_valid* qos_snap*}]
set_output_delay [expr {$apb_period * 0.2}] -clock apb_clk \
    [get_ports {prdata* pready pslverr irq}]
set_output_delay [expr {$apb_period * 0.2}] -clock apb_clk \
    [get_ports {qos_cfg* qos_commit_valid* qos_clear_valid*}]
set_input_delay  [expr {$clk_period * 0.2}] -clock noc_clk \
    [get_ports {noc_rst decerr_valid* decerr_info* cong_value*}]
set_output_delay [expr {$clk_period * 0.2}] -clock noc_clk [get_ports {tgt_lo_cap* cong_base*}]

# Clock crossing: the two clocks have no phase relation, and every path between them runs through
# the handshake bundle synchronizers (bsn_hs_sync: error-log and congestion snapshots to apb_clk,
# control word to noc_clk): the request and acknowledge levels into their two-flop synchronizers,
# and the word, held stable in its source register from before the request until the acknowledge,
# into its destination register. A setup check between unrelated edges means nothing there, so the
# clocks are asynchronous groups. syn/pnr_check.tcl checks those same paths against one noc_clk
# period.
set_clock_groups -asynchronous -name apb_noc_async -group apb_clk -group noc_clk


# Resets: each comes from the register of its domain's reset synchronizer (bsn_rst_sync) and
# carries the input delay of its domain above, so it is timed like any other input: no exception
# is needed once placement has built its buffer tree.
