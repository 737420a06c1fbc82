# Timing constraints of the edge-pair top, bsn_edge_pair_top, for its layout. ASAP7 units (ps).
# Clocks at the reference flow: noc_clk 625 MHz, agent_clk 400 MHz (the one agent clock, of
# initiator 2, the asynchronous 32-bit port), apb_clk 100 MHz.
#
# Port delays: every port is given an input or output delay of 20 percent of the period of the
# clock of its domain. The SoC side of each port is assumed to launch from and capture into its
# own registers, so 20 percent leaves the wire and the SoC's own logic a share of the cycle and
# the block the rest (the regulators' combinational AxVALID and AxREADY paths lie inside the top
# here, between the SoC's two 20 percent shares). Initiators 0 and 1 are synchronous and run on
# noc_clk; initiator 2 runs on agent_clk; the invalidation ports are on their tile's clock (ports
# 0 and 1 on noc_clk, port 2, the 32-bit tile of initiator 2, on agent_clk); the target port and
# the Q-Channel outputs are on noc_clk; the APB port and irq are on apb_clk.
#
# Asynchronous inputs: the reset inputs enter only the first flop of a bsn_rst_sync and qreq_n
# only the first flop of its two-flop synchronizer (bsn_sync_2ff in bsn_qch_ctrl, on noc_clk).
# Each carries the input delay of the domain of its synchronizer, so that first flop is timed
# like any input register and the wire to it is bounded by the rest of the cycle (no exception
# is needed; a metastable first stage resolves in the second).
current_design bsn_edge_pair_top

# clk_period is the fastest clock; the flow also reads it as the delay target of its mapping.
set clk_period   1600
set agent_period 2500
set apb_period   10000
set io_share     0.2

create_clock -name noc_clk   -period $clk_period   [get_ports noc_clk]
create_clock -name agent_clk -period $agent_period [get_ports agent_clk*]
create_clock -name apb_clk   -period $apb_period   [get_ports apb_clk]

# Port environment. Every input but the clocks is driven by a BUFx2_ASAP7_75t_R and every output
# drives 3.898 fF (ABC_LOAD_IN_FF, the load the platform's flow maps for). Minimum delays: an
# input changes at the earliest 30 ps after its clock edge, the clock-to-Q of
# DFFHQNx1_ASAP7_75t_R at the fast corner (29.7 ps, RVT FF liberty) with no wire; an output must
# hold 10 ps past the edge, that flop's hold time at the fast corner (8.8 ps) rounded up.
set in_min  30
set out_min -10
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
    [delete_from_list [all_inputs] [get_ports {noc_clk agent_clk* apb_clk}]]
set_load 3.898 [all_outputs]

# One port's delays on a clock of the given period.
proc bsn_port_delay {port clk period} {
  upvar in_min in_min out_min out_min io_share io_share
  if {[get_property $port direction] eq "input"} {
    set_input_delay  -max [expr {$period * $io_share}] -clock $clk $port
    set_input_delay  -min $in_min                      -clock $clk $port
  } else {
    set_output_delay -max [expr {$period * $io_share}] -clock $clk $port
    set_output_delay -min $out_min                     -clock $clk $port
  }
}

# Clock of a bit of an initiator or invalidation port: the ports are packed [NUM][field] arrays,
# so bit b of a port of W bits belongs to initiator (or invalidation port) b / (W / 3); index 2
# of each is on agent_clk, the others on noc_clk.
set num_ports 3
set agent_idx 2
set bits [dict create]
foreach port [get_ports {ini_* inv_*}] {
  if {[regexp {^(\w+)\[(\d+)\]$} [get_name $port] -> base bit]} {
    dict incr bits $base
  }
}
foreach port [get_ports {ini_* inv_*}] {
  if {[regexp {^(\w+)\[(\d+)\]$} [get_name $port] -> base bit]} {
    set per_port [expr {[dict get $bits $base] / $num_ports}]
  } else {
    error "bsn_edge_pair.sdc: port [get_name $port] is not a bit of a bus"
  }
  if {$bit / $per_port == $agent_idx} {
    bsn_port_delay $port agent_clk $agent_period
  } else {
    bsn_port_delay $port noc_clk $clk_period
  }
}

foreach port [get_ports {tgt_* noc_rst_n qreq_n qaccept_n qdeny}] {
  bsn_port_delay $port noc_clk $clk_period
}
foreach port [get_ports agent_rst_n*] {
  bsn_port_delay $port agent_clk $agent_period
}
foreach port [get_ports {presetn psel penable pwrite paddr* pwdata* pstrb* pprot* prdata* pready
                         pslverr irq}] {
  bsn_port_delay $port apb_clk $apb_period
}

# qactive: its registered term (bsn_qch_ctrl, noc_clk) is timed as a noc_clk output; the paths
# from the initiator ports' ARVALID and AWVALID and from the register block's noc_clk request
# are false paths, below.
bsn_port_delay [get_ports qactive] noc_clk $clk_period

# Clock crossings: the three clocks have no phase relation. Every path between them runs through
# the project's crossing cells: the gray-pointer asynchronous FIFOs of the width and clock adapter
# (gray pointers into two-flop synchronizers; the FIFO array, written at least two read-clock
# cycles before its entry is selected, into the read-side register), the handshake bundle
# synchronizers between the register block and the noc_clk units and between the regulator
# settings and the agent clock (request and acknowledge levels into two-flop synchronizers; the
# word held stable in its source register until the acknowledge), the reset synchronizers and
# the qreq_n synchronizer. A setup or hold check between unrelated edges means nothing there, so
# the clocks are asynchronous groups; syn/pnr.sh checks those same paths against a maximum delay
# of one noc_clk period.
set_clock_groups -asynchronous -name edge_pair_async \
    -group noc_clk -group agent_clk -group apb_clk

# qactive: asynchronous by design (AMBA Low Power Interface Specification, Q-Channel: QACTIVE
# may be driven asynchronously). It is the OR (bsn_async_or) of every initiator port's ARVALID
# and AWVALID, on noc_clk or agent_clk, of the register block's noc_clk request (an apb_clk
# register, high while an APB access waits for noc_clk) and of one noc_clk register, so that an
# agent request or a waiting APB access raises it while noc_clk is stopped; the SoC's clock
# controller synchronizes it. The paths from those inputs to qactive belong to no clock: false
# paths (only those; the noc_clk register's path to qactive is not excepted). The noc_clk
# request is the one apb_clk startpoint with a path to qactive, so it is named by its clock.
set_false_path -from [get_ports {ini_arvalid* ini_awvalid*}] -to [get_ports qactive]
set_false_path -from [get_clocks apb_clk] -to [get_ports qactive]
