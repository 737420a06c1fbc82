# OpenSTA on one synthesized unit at the slow corner, before placement (ideal clocks).
# Environment: LIB_FILES (slow-corner liberty files, standard cells first: their units, ps, are
# the SDC's), NETLIST, TOP, SDC_FILE, SUMMARY (file for the per-clock summary lines).
# Fails (exit status 1, no summary) when a port has no delay (see the port check below).
# Reports: for every clock, the worst setup path ending at it, with its slack, start, end and
# logic depth (cells in series, buffers included). With two clocks, the paths between them are
# asynchronous clock groups in the SDC; here they are also checked against a maximum delay of one
# period of the faster clock: the bound that bsn_async_fifo states for its crossing paths, and a
# safe one for bsn_hs_sync, whose word is stable for two destination cycles when it is sampled.
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)

report_units
check_setup -verbose

# Port check: every input but the clocks starts, and every output ends, a path timed against a
# clock, or is named in a set_false_path -from of the SDC (the pre-placement resets, with their
# reason there). A port with no path at all (an input that drives no logic, an output driven by
# a constant) is listed apart. Any other port has no delay: the unit fails.
set clock_ports {}
foreach clk [all_clocks] {
  foreach src [get_property $clk sources] {
    lappend clock_ports [get_full_name $src]
  }
}
set excepted {}
set sdc [open $::env(SDC_FILE)]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^\s*set_false_path\s+-from\s+\[get_ports\s+\{?([^\]\}]+)\}?\]} $line -> names]} {
    foreach name $names {
      lappend excepted $name
    }
  }
}
close $sdc
set no_delay 0
set no_path 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  set skip 0
  foreach pattern $excepted {
    if {[string match $pattern $name]} {
      set skip 1
    }
  }
  if {$skip} {
    continue
  }
  # A finite worst slack through the port: a timed path. Only the others are searched path by
  # path (the search is slow on a unit with thousands of ports).
  set slack [get_property $port slack_max]
  if {$slack ne "INF" && $slack < 1e29} {
    continue
  }
  set dir [get_property $port direction]
  set paths [expr {$dir eq "input" ?
                   [find_timing_paths -from $port -path_delay max -unconstrained] :
                   [find_timing_paths -to $port -path_delay max -unconstrained]}]
  set constrained 0
  foreach path_end $paths {
    set slack [get_property $path_end slack]
    if {$slack ne "INF" && $slack < 1e29} {
      set constrained 1
    }
  }
  if {[llength $paths] == 0} {
    incr no_path
    puts "sta: port $name has no path"
  } elseif {!$constrained} {
    incr no_delay
    puts "sta: no delay on port $name"
  }
}
puts "sta: $no_delay ports without a delay, $no_path ports without a path"
if {$no_delay > 0} {
  puts "sta: FAIL: $no_delay ports without a delay (listed above)"
  exit 1
}

set summary [open $::env(SUMMARY) w]

# Worst setup path among paths (a list of path ends, at most one): one summary line.
proc summarize {out label path_ends} {
  if {[llength $path_ends] == 0} {
    puts "sta: no constrained path for $label"
    exit 1
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  # Points: the start pin, an input and an output pin per cell, the end pin.
  set depth [expr {([llength [get_property $path_end points]] - 2) / 2}]
  puts $out [format "%s %.1f %d %s %s" $label $slack $depth $start $end]
}

set clocks [get_clocks *]
set min_period 1e9
foreach clk $clocks {
  set period [get_property $clk period]
  if {$period < $min_period} {
    set min_period $period
  }
  set name [get_name $clk]
  puts "\n==== worst setup path to $name ===="
  report_checks -path_delay max -to $clk -group_path_count 1 -fields {slew cap fanout} -digits 1
  summarize $summary $name [find_timing_paths -path_delay max -to $clk -group_path_count 1]
}
report_worst_slack -max -digits 1
report_tns -digits 1

if {[llength $clocks] > 1} {
  # The asynchronous groups give way to the maximum delays; the SDC names its groups.
  set groups {}
  set sdc [open $::env(SDC_FILE)]
  foreach line [split [read $sdc] "\n"] {
    if {[regexp {^\s*set_clock_groups\s.*-name\s+(\S+)} $line -> group]} {
      lappend groups $group
    }
  }
  close $sdc
  if {[llength $groups] == 0} {
    puts "sta: two clocks and no named set_clock_groups in $::env(SDC_FILE)"
    exit 1
  }
  foreach group $groups {
    unset_clock_groups -asynchronous -name $group
  }
  foreach from $clocks {
    foreach to $clocks {
      if {$from ne $to} {
        set_max_delay $min_period -from $from -to $to
      }
    }
  }
  foreach from $clocks {
    foreach to $clocks {
      if {$from ne $to} {
        set label "[get_name $from]->[get_name $to]"
        puts "\n==== crossing $label, maximum delay $min_period ===="
        report_checks -path_delay max -from $from -to $to -group_path_count 1 -digits 1
        set paths [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1]
        summarize $summary $label $paths
      }
    }
  }
}

puts $summary "done"
close $summary
