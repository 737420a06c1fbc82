#!/usr/bin/env bash
# make pnr: layout of the smallest shipped configuration (edge-pair) with the stock OpenROAD flow
# scripts in FLOW_HOME, platform asap7, from synthesis to the final database; then a check of
# each layout from the flow's own results (syn/pnr_check.tcl on the final database with its
# extracted parasitics, and the detailed router's DRC count) and one table: cells, area,
# utilization, worst and total negative setup slack and worst hold slack at the slow (WC) and
# fast (BC) corners, DRC violations, routed nets, run time.
# A unit folder syn/pnr/<unit>/ holds config.mk, files.f (rtl/bsn_common.f is read as
# rtl/bsn_common_asap7.f, the technology RAM wrappers) and its SDC. Work folder:
# build/pnr/<unit>. Usage: syn/pnr.sh [unit ...] (default: every edge-pair unit). Units run
# one at a time. PNR_CORES (default 2) is the flow's thread count. After synthesis, a unit's
# layout waits while less than PNR_MIN_MEM_MB (default 10240) MB of memory is available, for at
# most PNR_MEM_WAIT_MIN (default 60) minutes, and then fails. PNR_STEP=synth stops after
# synthesis and prints each unit's cell count and area; PNR_RESUME=1 keeps the work folder, so
# the flow goes on from the steps already done.
# Exit status 1 if a flow step fails, a report is missing or unparsed, a net is unrouted, the
# router reports a DRC violation, a port has no delay or a slack is negative.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts (flow folder)}"
for tool in yosys openroad make python3; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool not found"; exit 1; }
done
export TMPDIR=/tmp
# Yosys recurses deeply on the whole edge-pair top: with the usual 8 MB stack its synthesis of
# this release's RTL ended in a segmentation fault at a stack guard page (in OPT_CLEAN); a 1 GB
# stack limit (threads take it as their stack size) synthesizes it.
ulimit -s 1048576 || { echo "pnr: cannot raise the stack limit to 1 GB"; exit 1; }

units=("$@")
[ ${#units[@]} -gt 0 ] ||
  units=(qos regblock router adapter adapter_sync tgt_ni ini_ni inv_ni inv_adapter inv_adapter_sync)
cores=${PNR_CORES:-2}
min_mem=${PNR_MIN_MEM_MB:-10240}
mem_wait=${PNR_MEM_WAIT_MIN:-60}
step=${PNR_STEP:-finish}
resume=${PNR_RESUME:-0}
if [ "$step" != finish ] && [ "$step" != synth ]; then
  echo "pnr: PNR_STEP must be finish or synth"
  exit 1
fi

# Expand a .f file list (lines "-f <list>" nest) into absolute paths, with the ASAP7 common cells;
# a file named by two lists is read once.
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

# Value of a "name value" line of a summary file.
field() {
  awk -v k="$2" '$1 == k {print $2; found = 1} END {exit !found}' "$1"
}

# Layout and check of one unit; the result is build/pnr/<unit>/summary.txt.
run_unit() {
  local unit=$1
  local cfg="$root/syn/pnr/$unit/config.mk"
  local work="$root/build/pnr/$unit"
  local files nick wc_libs bc_libs base avail waited start drc_json drc_rpt drc_listed drc
  if [ ! -f "$cfg" ] || [ ! -f "$root/syn/pnr/$unit/files.f" ]; then
    echo "no syn/pnr/$unit/config.mk or syn/pnr/$unit/files.f"
    return 1
  fi
  [ "$resume" = 1 ] || rm -rf "$work"
  mkdir -p "$work"
  files=$(expand_list "$root/syn/pnr/$unit/files.f" | awk '!seen[$0]++' | tr '\n' ' ')
  local flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$cfg" WORK_HOME="$work"
              REPO="$root" VERILOG_FILES="$files" NUM_CORES="$cores")
  start=$(date +%s)
  # Synthesis needs little memory; the layout steps wait for enough of it.
  "${flow[@]}" synth >> "$work/flow.log" 2>&1 || { echo "flow failed: $work/flow.log"; return 1; }
  if [ "$step" = synth ]; then
    nick=$("${flow[@]}" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME[:=]* *//p')
    awk '/^ *[0-9]+ +[0-9.E+-]+ +cells$/ {c = $1} /Chip area/ {a = $NF}
         END {print "cells", c; print "area", a; exit (c == "" || a == "")}' \
      "$work/reports/asap7/$nick/base/synth_stat.txt" > "$work/synth_summary.txt" ||
      { echo "no cell count or area after synthesis"; return 1; }
    return 0
  fi
  waited=0
  while avail=$(free -m | awk '/^Mem:/ {print $7}'); [ "${avail:-0}" -lt "$min_mem" ]; do
    if [ "$waited" -ge "$mem_wait" ]; then
      echo "only ${avail:-unknown} MB of memory available, $min_mem MB needed: layout not started"
      return 1
    fi
    sleep 60
    waited=$((waited + 1))
  done
  "${flow[@]}" finish >> "$work/flow.log" 2>&1 || { echo "flow failed: $work/flow.log"; return 1; }
  echo "minutes $(( ($(date +%s) - start + 30) / 60 ))" > "$work/run_time.txt"
  nick=$("${flow[@]}" -s print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME[:=]* *//p')
  wc_libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES[:=]* *//p')
  bc_libs=$("${flow[@]}" -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES[:=]* *//p')
  base="$work/results/asap7/$nick/base"
  if [ ! -f "$base/6_final.odb" ] || [ ! -f "$base/6_final.sdc" ]; then
    echo "no final database or SDC in $base"
    return 1
  fi
  ODB="$base/6_final.odb" SDC_FILE="$base/6_final.sdc" SPEF="$base/6_final.spef" \
    WC_LIBS="$wc_libs" BC_LIBS="$bc_libs" SUMMARY="$work/summary.txt" \
    openroad -no_init -exit "$root/syn/pnr_check.tcl" > "$work/check.log" 2>&1
  if ! grep -qx done "$work/summary.txt" 2> /dev/null; then
    echo "check failed: $work/check.log"
    return 1
  fi
  # DRC violations: the detailed router's metric (5_2_route.json), and its final report, which
  # lists one "violation type" per violation where it was written; the larger count stands.
  drc_json="$work/logs/asap7/$nick/base/5_2_route.json"
  drc_rpt="$work/reports/asap7/$nick/base/5_route_drc.rpt"
  drc=$(python3 -c 'import json, sys
print(int(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"]))' "$drc_json") ||
    { echo "no DRC count in $drc_json"; return 1; }
  if [ -f "$drc_rpt" ]; then
    drc_listed=$(grep -c 'violation type' "$drc_rpt")
    [ "$drc_listed" -le "$drc" ] || drc=$drc_listed
  fi
  echo "drc $drc" >> "$work/summary.txt"
  cat "$work/run_time.txt" >> "$work/summary.txt"
}

mkdir -p "$root/build/pnr"
status=0
# Synthesis only: the cell count and area of each unit, to choose between a whole layout and a
# layout unit by unit.
if [ "$step" = synth ]; then
  for unit in "${units[@]}"; do
    if run_unit "$unit" > "$root/build/pnr/$unit.status" 2>&1; then
      printf '%-10s %8s cells %10s um2\n' "$unit" \
        "$(field "$root/build/pnr/$unit/synth_summary.txt" cells)" \
        "$(field "$root/build/pnr/$unit/synth_summary.txt" area)"
    else
      printf '%-10s FAILED: %s\n' "$unit" "$(head -1 "$root/build/pnr/$unit.status")"
      status=1
    fi
  done
  exit "$status"
fi
for unit in "${units[@]}"; do
  echo "pnr: $unit"
  if ! run_unit "$unit" > "$root/build/pnr/$unit.status" 2>&1; then
    echo "pnr: $unit FAILED: $(cat "$root/build/pnr/$unit.status")"
    echo 1 > "$root/build/pnr/$unit.rc"
    status=1
  else
    echo 0 > "$root/build/pnr/$unit.rc"
  fi
done

keys=(cells area utilization setup_ws_WC setup_tns_WC hold_ws_WC setup_ws_BC setup_tns_BC
      hold_ws_BC crossing_ws drc unrouted nets ports_no_delay minutes)
head='%-10s %6s %9s %5s %8s %9s %7s %8s %9s %7s %8s %4s %8s %6s %7s %4s %s\n'
printf "\n$head" unit cells "area(um2)" util "WNS(WC)" "TNS(WC)" "hold" "WNS(BC)" "TNS(BC)" \
  "hold" "cross" drc unrouted nets no_delay min result
for unit in "${units[@]}"; do
  sum="$root/build/pnr/$unit/summary.txt"
  if [ "$(cat "$root/build/pnr/$unit.rc")" != 0 ]; then
    printf '%-10s FAILED: %s\n' "$unit" "$(head -1 "$root/build/pnr/$unit.status")"
    continue
  fi
  vals=()
  ok=1
  clocks=$(field "$sum" clocks) || { clocks=missing; ok=0; }
  for k in "${keys[@]}"; do
    if [ "$k" = crossing_ws ] && [ "$clocks" = 1 ]; then
      vals+=("-")  # one clock: no crossing
      continue
    fi
    v=$(field "$sum" "$k") || { v=missing; ok=0; }
    vals+=("$v")
  done
  # Pass: every slack >= 0, no DRC violation, no unrouted net, every port with a delay.
  for k in setup_ws_WC hold_ws_WC setup_ws_BC hold_ws_BC crossing_ws; do
    [ "$k" != crossing_ws ] || [ "$clocks" != 1 ] || continue
    v=$(field "$sum" "$k") || continue
    awk -v s="$v" 'BEGIN {exit !(s + 0 == s && s >= 0)}' || ok=0
  done
  for k in drc unrouted ports_no_delay; do
    [ "$(field "$sum" "$k")" = 0 ] || ok=0
  done
  [ "$(field "$sum" design_is_routed)" = 1 ] || ok=0
  result=PASS
  [ "$ok" = 1 ] || { result=FAIL; status=1; }
  # shellcheck disable=SC2059
  printf "$head" "$unit" "${vals[@]}" "$result"
done
[ "$status" = 0 ] || echo "pnr: a unit failed, or missed a check (FAIL above)"
exit "$status"
