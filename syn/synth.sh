#!/usr/bin/env bash
# make synth: synthesize one bsn_router at server-mesh parameters (router (1, 1), five ports) for
# ASAP7 with the OpenROAD flow scripts in FLOW_HOME, then time the netlist with OpenSTA at the
# slow corner and print the worst setup path and its slack. Work folder: build/synth/router.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work="$root/build/synth/router"
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts (flow folder)}"
command -v yosys > /dev/null || { echo "synth: yosys not found"; exit 1; }
command -v sta > /dev/null || { echo "synth: sta (OpenSTA) not found"; exit 1; }
export TMPDIR=/tmp

# Expand a .f file list (lines "-f <list>" nest) into absolute paths.
expand_list() {
  local line
  while read -r line; do
    line=${line%%#*}
    line=${line%"${line##*[![:space:]]}"}
    [ -n "$line" ] || continue
    case "$line" in
      "-f "*) expand_list "$root/${line#-f }" ;;
      *) echo "$root/$line" ;;
    esac
  done < "$1"
}
files="$(expand_list "$root/rtl/bsn_router.f" | tr '\n' ' ') $root/syn/router/bsn_router_synth_top.sv"

mkdir -p "$work"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/router/config.mk" WORK_HOME="$work"
      REPO="$root" VERILOG_FILES="$files")
"${flow[@]}" synth
lib_files=$("${flow[@]}" --no-print-directory -s print-LIB_FILES | sed -n 's/^LIB_FILES[:=]* *//p')
netlist="$work/results/asap7/bsn_router/base/1_synth.v"
[ -f "$netlist" ] || netlist="$work/results/asap7/bsn_router/base/1_2_yosys.v"
LIB_FILES="$lib_files" NETLIST="$netlist" SDC_FILE="$root/syn/bsn_router.sdc" \
  sta -no_init -exit "$root/syn/sta_router.tcl" | tee "$work/sta_wc.txt"
grep -m 1 -A 3 'Chip area' "$work/reports/asap7/bsn_router/base/synth_stat.txt" || true
