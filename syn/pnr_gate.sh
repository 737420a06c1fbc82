#!/usr/bin/env bash
# Gate-level reset check of the edge-pair configuration (part of make pnr): the synthesized
# netlist of the whole bsn_edge_pair_top (syn/pnr/edge_pair/, synthesized by syn/pnr.sh with
# PNR_STEP=synth when build/pnr/edge_pair holds no netlist) simulated in Icarus with the
# platform's standard-cell models (the RVT cells and empty.v of FLOW_HOME's asap7
# verilog/stdcell folder, read where they lie) and the project's register-file macro model
# (dv/tech/), from an unknown initial state: dv/tb/gate_edge/bsn_gate_edge_tb.sv. Work folder:
# build/gate_edge. Exit status 1 unless the test prints TEST PASSED.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts (flow folder)}"
for tool in iverilog vvp; do
  command -v "$tool" > /dev/null || { echo "pnr gate: $tool not found"; exit 1; }
done
export TMPDIR=/tmp

netlist="$root/build/pnr/edge_pair/results/asap7/bsn_edge_pair/base/1_2_yosys.v"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
work="$root/build/gate_edge"
if [ ! -f "$netlist" ]; then
  PNR_STEP=synth bash "$root/syn/pnr.sh" edge_pair || { echo "pnr gate: synthesis failed"; exit 1; }
fi
models=("$cells"/*RVT*.v "$cells/empty.v")
if [ ! -f "${models[0]}" ] || [ ! -f "$cells/empty.v" ]; then
  echo "pnr gate: no cell models in $cells"
  exit 1
fi
# The netlist names the macros it holds; each needs the project's model.
macro_models=()
for macro in $(grep -o '^ *fakeregfile_[0-9x]* ' "$netlist" | sort -u); do
  [ -f "$root/dv/tech/$macro.sv" ] || { echo "pnr gate: no model dv/tech/$macro.sv"; exit 1; }
  macro_models+=("$root/dv/tech/$macro.sv")
done

rm -rf "$work"
mkdir -p "$work"
# The cell models' timing checks are not supported by Icarus ("sorry: ifnone"); the netlist is
# simulated with zero delay, so they are not needed.
if ! iverilog -g2012 -o "$work/sim" -s bsn_gate_edge_tb \
     "$root/dv/tb/gate_edge/bsn_gate_edge_tb.sv" "${macro_models[@]}" "$netlist" "${models[@]}" \
     > "$work/compile.log" 2>&1; then
  echo "pnr gate: compile failed: $work/compile.log"
  exit 1
fi
vvp -n "$work/sim" > "$work/run.log" 2>&1
grep -E '^(MEASURE|TEST)' "$work/run.log"
if [ "$(grep -c '^TEST PASSED' "$work/run.log")" = 1 ] && ! grep -q '^TEST FAILED' "$work/run.log"
then
  exit 0
fi
echo "pnr gate: gate_edge_reset failed: $work/run.log"
exit 1
