# Timing constraints of the edge-pair top, bsn_edge_pair_top, for its layout. ASAP7 units (ps).
# Clocks at the reference flow: noc_clk 625 MHz, agent_clk 400 MHz (the one agent clock, of
# initiator 2, the asynchronous 32-bit port), apb_clk 100 MHz.
#
# Port delays: every port is given an input or output delay of 20 percent of the period of the
# clock of its domain. The SoC side of each port is assumed to launch from and capture into its
# own registers, so 20 percent leaves the wire and the SoC's own logic a share of the cycle and
# the block the rest. Initiators 0 and 1 are synchronous and run on noc_clk; initiator 2 runs on
# agent_clk; the target port is on noc_clk; the APB port and irq are on apb_clk. The reset inputs
# are asynchronous and enter only the first flop of a bsn_rst_sync; they carry the delay of their
# domain as well, so that flop is timed like any input register (no exception is needed).
current_design bsn_edge_pair_top

# clk_period is the fastest clock; the flow also reads it as the delay target of its mapping.
set clk_period   1600
set agent_period 2500
set apb_period   10000
set io_share     0.2

create_clock -name noc_clk   -period $clk_period   [get_ports noc_clk]
create_clock -name agent_clk -period $agent_period [get_ports agent_clk*]
create_clock -name apb_clk   -period $apb_period   [get_ports apb_clk]

# Clock of a bit of an initiator port: the ports are packed [NUM_INI][field] arrays, so bit b of
# a port of W bits belongs to initiator b / (W / 3).
set num_ini 3
set agent_ini 2
set ini_bits [dict create]
foreach port [get_ports ini_*] {
  if {[regexp {^(\w+)\[(\d+)\]$} [get_name $port] -> base bit]} {
    dict incr ini_bits $base
  }
}
foreach port [get_ports ini_*] {
  if {![regexp {^(\w+)\[(\d+)\]$} [get_name $port] -> base bit]} {
    error "bsn_edge_pair.sdc: initiator port [get_name $port] is not a bit of a bus"
  }
  set per_ini [expr {[dict get $ini_bits $base] / $num_ini}]
  if {$bit / $per_ini == $agent_ini} {
    set clk agent_clk
    set period $agent_period
  } else {
    set clk noc_clk
    set period $clk_period
  }
  if {[get_property $port direction] eq "input"} {
    set_input_delay [expr {$period * $io_share}] -clock $clk $port
  } else {
    set_output_delay [expr {$period * $io_share}] -clock $clk $port
  }
}

set_input_delay  [expr {$clk_period * $io_share}] -clock noc_clk \
    [get_ports -filter "direction == input" {tgt_* noc_rst_n}]
set_output_delay [expr {$clk_period * $io_share}] -clock noc_clk \
    [get_ports -filter "direction == output" tgt_*]
set_input_delay  [expr {$agent_period * $io_share}] -clock agent_clk [get_ports agent_rst_n*]
set_input_delay  [expr {$apb_period * $io_share}] -clock apb_clk \
    [get_ports {presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_output_delay [expr {$apb_period * $io_share}] -clock apb_clk \
    [get_ports {prdata* pready pslverr irq}]

# Clock crossings: the three clocks have no phase relation. Every path between them runs through
# the project's crossing cells: the gray-pointer asynchronous FIFOs of the width and clock adapter
# (gray pointers into two-flop synchronizers; the FIFO array, written at least two read-clock
# cycles before its entry is selected, into the read-side register), the handshake bundle
# synchronizers between the register block and the noc_clk units and between the regulator
# settings and the agent clock (request and acknowledge levels into two-flop synchronizers; the
# word held stable in its source register until the acknowledge), and the reset synchronizers. A
# setup or hold check between unrelated edges means nothing there, so the clocks are asynchronous
# groups; syn/pnr.sh checks those same paths against a maximum delay of one noc_clk period.
set_clock_groups -asynchronous -name edge_pair_async \
    -group noc_clk -group agent_clk -group apb_clk

# qactive: asynchronous by design (AMBA Low Power Interface Specification, Q-Channel: QACTIVE
# may be driven asynchronously). It is the OR (bsn_async_or) of every initiator port's ARVALID
# and AWVALID, on noc_clk or agent_clk, and of one noc_clk register, so that an agent request
# raises it while noc_clk is stopped; the SoC's clock controller synchronizes it. The paths from
# those inputs to qactive belong to no clock: false paths (only those; the noc_clk register's
# path to qactive is not excepted).
set_false_path -from [get_ports {ini_arvalid* ini_awvalid*}] -to [get_ports qactive]
