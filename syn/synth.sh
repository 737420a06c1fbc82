#!/usr/bin/env bash
# make synth: synthesize every distinct unit of server-mesh at its parameters for ASAP7 with the
# OpenROAD flow scripts in FLOW_HOME, time each netlist with OpenSTA at the slow corner
# (syn/sta.tcl) and print one table: unit, cells, area, worst setup slack per clock and across
# each clock crossing (against one period of the faster clock), with the worst path. Before
# placement: ideal clocks, no hold, no fast corner. A unit folder syn/<unit>/ holds config.mk and
# files.f (the synthesis file list; rtl/bsn_common.f is read as rtl/bsn_common_asap7.f, the
# technology RAM wrappers). Work folder: build/synth/<unit>. Usage: syn/synth.sh [unit ...]
# (default: all). At most two units run at a time (SYNTH_JOBS, 1 or 2). Exit status 1 if a unit
# fails to synthesize or to report, if a port has no delay (syn/sta.tcl), or if a slack is
# negative.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts (flow folder)}"
for tool in yosys sta make; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done
export TMPDIR=/tmp

all_units=(router ini_ni tgt_ni inv_ni adapter_128 adapter_64 inv_adapter regblock qos)
units=("$@")
[ ${#units[@]} -gt 0 ] || units=("${all_units[@]}")
jobs_max=${SYNTH_JOBS:-2}
if [ "$jobs_max" != 1 ] && [ "$jobs_max" != 2 ]; then
  echo "synth: SYNTH_JOBS must be 1 or 2"
  exit 1
fi

# Expand a .f file list (lines "-f <list>" nest) into absolute paths, with the ASAP7 common cells.
expand_list() {
  local line list
  while read -r line; do
    line=${line%%#*}
    line=${line%"${line##*[![:space:]]}"}
    [ -n "$line" ] || continue
    case "$line" in
      "-f "*)
        list=${line#-f }
        [ "$list" != rtl/bsn_common.f ] || list=rtl/bsn_common_asap7.f
        expand_list "$root/$list"
        ;;
      *) echo "$root/$line" ;;
    esac
  done < "$1"
}

# Synthesis and timing of one unit; the result is build/synth/<unit>/summary.txt.
run_unit() {
  local unit=$1
  local cfg="$root/syn/$unit/config.mk"
  local work="$root/build/synth/$unit"
  local files top nick lib_files sdc netlist stat
  rm -rf "$work"
  mkdir -p "$work"
  if [ ! -f "$cfg" ] || [ ! -f "$root/syn/$unit/files.f" ]; then
    echo "no syn/$unit/config.mk or syn/$unit/files.f"
    return 1
  fi
  files=$(expand_list "$root/syn/$unit/files.f" | tr '\n' ' ')
  local flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$cfg" WORK_HOME="$work"
              REPO="$root" VERILOG_FILES="$files")
  "${flow[@]}" synth > "$work/flow.log" 2>&1 || { echo "flow failed: $work/flow.log"; return 1; }
  top=$("${flow[@]}" -s print-DESIGN_NAME | sed -n 's/^DESIGN_NAME[:=]* *//p')
  nick=$("${flow[@]}" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME[:=]* *//p')
  lib_files=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES[:=]* *//p')
  sdc=$("${flow[@]}" -s print-SDC_FILE | sed -n 's/^SDC_FILE[:=]* *//p')
  netlist="$work/results/asap7/$nick/base/1_2_yosys.v"
  stat="$work/reports/asap7/$nick/base/synth_stat.txt"
  [ -f "$netlist" ] && [ -f "$stat" ] || { echo "no netlist or statistics in $work"; return 1; }
  LIB_FILES="$lib_files" NETLIST="$netlist" TOP="$top" SDC_FILE="$sdc" \
    SUMMARY="$work/summary.txt" sta -no_init -exit "$root/syn/sta.tcl" > "$work/sta_wc.txt" 2>&1
  if ! grep -qx done "$work/summary.txt" 2> /dev/null; then
    echo "timing failed: $(grep -m1 '^sta: FAIL' "$work/sta_wc.txt") $work/sta_wc.txt"
    return 1
  fi
  # Cells and area of the top (the last "cells" and "Chip area" lines cover the whole design).
  if ! awk '/^ *[0-9]+ +[0-9.E+-]+ +cells$/ {c = $1} /Chip area/ {a = $NF}
            END {print "cells", c; print "area", a; exit (c == "" || a == "")}' "$stat" \
       >> "$work/summary.txt"; then
    echo "no cell count or area in $stat"
    return 1
  fi
}

# Start every unit, at most jobs_max at a time; each leaves its exit status in
# build/synth/<unit>.rc and its error message in build/synth/<unit>.status.
mkdir -p "$root/build/synth"
for unit in "${units[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
  echo "synth: $unit"
  rm -f "$root/build/synth/$unit.rc" "$root/build/synth/$unit.status"
  ( rc=0; run_unit "$unit" > "$root/build/synth/$unit.status" 2>&1 || rc=1
    echo "$rc" > "$root/build/synth/$unit.rc" ) &
done
wait

status=0
row='%-12s %8s %10s  %-19s %9s %5s\n'
printf "\n$row" unit cells "area(um2)" clock "slack(ps)" depth
for unit in "${units[@]}"; do
  sum="$root/build/synth/$unit/summary.txt"
  if [ "$(cat "$root/build/synth/$unit.rc" 2> /dev/null)" != 0 ]; then
    printf '%-12s FAILED: %s\n' "$unit" "$(cat "$root/build/synth/$unit.status")"
    status=1
    continue
  fi
  cells=$(awk '$1 == "cells" {print $2}' "$sum")
  area=$(awk '$1 == "area" {printf "%.1f", $2}' "$sum")
  # Summary lines: clock (or crossing), slack, logic depth, start and end of the worst path.
  while read -r label slack depth start end; do
    printf "$row" "$unit" "$cells" "$area" "$label" "$slack" "$depth"
    printf '%14s from %s\n%14s to   %s\n' "" "$start" "" "$end"
    if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
      status=1
    fi
  done < <(grep -v -e '^done$' -e '^cells ' -e '^area ' "$sum")
done
[ "$status" = 0 ] || echo "synth: a unit failed, or missed timing (negative slack above)"
exit "$status"
