# OpenROAD check of one finished layout (make pnr): reads the flow's final database, its SDC and
# its extracted parasitics, and writes one summary file of "name value" lines, then "done".
# Environment: ODB, SDC_FILE, SPEF, WC_LIBS and BC_LIBS (liberty files of the slow and fast
# corners), SUMMARY (the summary file).
# Figures: cells (standard cells and macros, without fill, tap and end cells), macros, area
# (um2), utilization (percent of the core), nets (signal and clock nets with two or more pins),
# unrouted (such nets without routing), ports_no_delay (ports without an input or output delay),
# setup and hold worst slack and total negative slack per corner (ps), and the worst setup slack
# of the clock crossings against one period of the fastest clock (ps).
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC_FILE)
if {![file exists $::env(SPEF)]} {
  puts "pnr_check: no parasitics $::env(SPEF)"
  exit 1
}
# One extraction (the platform's RC rules) annotates both corners.
read_spef -corner WC $::env(SPEF)
read_spef -corner BC $::env(SPEF)
set_propagated_clock [all_clocks]

set summary [open $::env(SUMMARY) w]
set block [ord::get_db_block]
set dbu [$block getDefUnits]

# Cells and area: every instance but the physical-only ones.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || [string match "*WELLTAP*" $type] || [string match "ENDCAP*" $type]} {
    continue
  }
  if {[string match "*TAPCELL*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $area]
puts $summary [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# Routing: every signal or clock net with at least two pins has wires.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "pnr_check: unrouted net [$net getName]"
  }
}
puts $summary "nets $nets"
puts $summary "unrouted $unrouted"
if {![design_is_routed]} {
  puts "pnr_check: design_is_routed reports unrouted nets"
  puts $summary "design_is_routed 0"
} else {
  puts $summary "design_is_routed 1"
}

# Port delays: every input but the clocks has an input delay, every output an output delay.
set clock_ports {}
foreach clk [all_clocks] {
  foreach src [get_property $clk sources] {
    lappend clock_ports [get_full_name $src]
  }
}
set no_delay 0
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  set dir [get_property $port direction]
  set paths [expr {$dir eq "input" ?
                   [find_timing_paths -from $port -path_delay max -unconstrained] :
                   [find_timing_paths -to $port -path_delay max -unconstrained]}]
  # A port with a delay starts or ends a path with a clock; a port that drives nothing (an unused
  # upper lane of a narrow initiator) has no path at all and is counted apart.
  set constrained 0
  foreach path_end $paths {
    if {[get_property $path_end slack] ne "INF" && [get_property $path_end slack] < 1e29} {
      set constrained 1
    }
  }
  if {[llength $paths] > 0 && !$constrained} {
    incr no_delay
    puts "pnr_check: no delay on port $name"
  }
}
puts $summary "ports_no_delay $no_delay"

# Worst slack and total negative slack of one corner and check (max: setup, min: hold).
proc corner_slack {out corner delay label} {
  set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
  if {[llength $worst] == 0} {
    puts "pnr_check: no constrained $label path at corner $corner"
    exit 1
  }
  # One path per path group (clock): the worst slack is the least of them, not the first.
  set ws [get_property [lindex $worst 0] slack]
  foreach path_end $worst {
    set ws [expr {min($ws, [get_property $path_end slack])}]
  }
  set tns 0.0
  foreach p [find_timing_paths -path_delay $delay -corner $corner -group_path_count 100000 \
               -endpoint_path_count 1 -slack_max 0] {
    set tns [expr {$tns + [get_property $p slack]}]
  }
  puts $out [format "%s_ws_%s %.1f" $label $corner $ws]
  puts $out [format "%s_tns_%s %.1f" $label $corner $tns]
  puts "\n==== worst $label path, corner $corner ===="
  report_checks -path_delay $delay -corner $corner -group_path_count 1 -digits 1 \
    -fields {slew cap fanout}
}
foreach corner {WC BC} {
  corner_slack $summary $corner max setup
  corner_slack $summary $corner min hold
}

# Clock crossings: the SDC makes the clocks asynchronous groups; here the groups give way to a
# maximum delay of one period of the fastest clock, the bound that the crossing cells state for
# their paths, checked for setup at the slow corner.
set clocks [all_clocks]
# A unit on one clock has no crossing: syn/pnr.sh asks for crossing_ws only where clocks > 1.
puts $summary "clocks [llength $clocks]"
if {[llength $clocks] > 1} {
  set min_period 1e9
  foreach clk $clocks {
    set min_period [expr {min($min_period, [get_property $clk period])}]
  }
  # The groups are named in the SDC (the flow writes them back with their names).
  set groups {}
  set sdc [open $::env(SDC_FILE)]
  foreach line [split [read $sdc] "\n"] {
    if {[regexp {^\s*set_clock_groups\s.*-name\s+(\S+)} $line -> group]} {
      lappend groups $group
    }
  }
  close $sdc
  if {[llength $groups] == 0} {
    puts "pnr_check: several clocks and no named set_clock_groups in $::env(SDC_FILE)"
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
  set cross_ws 1e9
  foreach from $clocks {
    foreach to $clocks {
      if {$from eq $to} {
        continue
      }
      set paths [find_timing_paths -path_delay max -corner WC -from $from -to $to \
                   -group_path_count 1]
      if {[llength $paths] == 0} {
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      puts "\n==== crossing [get_name $from] -> [get_name $to], maximum delay $min_period ===="
      report_checks -path_delay max -corner WC -from $from -to $to -group_path_count 1 -digits 1
      set cross_ws [expr {min($cross_ws, $slack)}]
    }
  }
  if {$cross_ws == 1e9} {
    puts "pnr_check: several clocks and no crossing path"
    exit 1
  }
  puts $summary [format "crossing_ws %.1f" $cross_ws]
}

puts $summary "done"
close $summary
