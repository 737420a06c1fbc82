#!/usr/bin/env bash
# make pnr-gate (also the last part of make pnr): two checks of the synthesized netlist of the
# whole edge-pair top, bsn_edge_pair_top (syn/pnr/edge_pair/, synthesized by syn/pnr.sh with
# PNR_STEP=synth when build/pnr/edge_pair holds no netlist, or one older than a file of the RTL
# or of syn/pnr/edge_pair/), with the platform's standard-cell models (the RVT cells and empty.v
# of FLOW_HOME's asap7 verilog/stdcell folder, read where they lie) and the project's models of
# the register-file macros the netlist holds (dv/tech/):
# - gate_edge_reset: Icarus, from an unknown initial state, every control output known after
#   reset (dv/tb/gate_edge/bsn_gate_edge_tb.sv); work folder build/gate_edge.
# - gate_top_edge: Verilator, the class-based top-level environment of top_edge
#   (dv/builds/gate_top_edge.f) with the netlist in place of the RTL top, from a random initial
#   state (+verilator+rand+reset+2), running top test GATE_TEST (default rand_rw) with
#   GATE_TXNS transactions per initiator (default 40) on seed GATE_SEED (default 1); work folder
#   build/gate_top_edge. GATE_JOBS (default 2) is the compile's job count.
# Prints one PASS or FAIL line per check. Exit status 1 if synthesis, a build or a check fails.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts (flow folder)}"
for tool in iverilog vvp verilator; do
  command -v "$tool" > /dev/null || { echo "pnr gate: $tool not found"; exit 1; }
done
export TMPDIR=/tmp
test_name=${GATE_TEST:-rand_rw}
txns=${GATE_TXNS:-40}
seed=${GATE_SEED:-1}
jobs=${GATE_JOBS:-2}

netlist="$root/build/pnr/edge_pair/results/asap7/bsn_edge_pair/base/1_2_yosys.v"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
# A netlist older than a source it was synthesized from is synthesized again.
if [ -f "$netlist" ] && [ -n "$(find "$root/rtl" "$root/syn/pnr/edge_pair" -type f \
     -newer "$netlist" -print -quit)" ]; then
  echo "pnr gate: netlist older than its sources, synthesizing again"
  rm -f "$netlist"
fi
if [ ! -f "$netlist" ]; then
  if ! PNR_STEP=synth bash "$root/syn/pnr.sh" edge_pair; then
    echo "pnr gate: synthesis FAIL"
    exit 1
  fi
fi
[ -f "$netlist" ] || { echo "pnr gate: synthesis wrote no netlist: FAIL"; exit 1; }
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

# Exactly one TEST PASSED and no TEST FAILED in a log.
passed() {
  [ "$(grep -c '^TEST PASSED' "$1")" = 1 ] && ! grep -q '^TEST FAILED' "$1"
}

status=0

# ---- gate_edge_reset: Icarus, from X ----
work="$root/build/gate_edge"
rm -rf "$work"
mkdir -p "$work"
# The cell models' timing checks are not supported by Icarus ("sorry: ifnone"); the netlist is
# simulated with zero delay, so they are not needed.
if ! iverilog -g2012 -o "$work/sim" -s bsn_gate_edge_tb \
     "$root/dv/tb/gate_edge/bsn_gate_edge_tb.sv" "${macro_models[@]}" "$netlist" "${models[@]}" \
     > "$work/compile.log" 2>&1; then
  echo "pnr gate: gate_edge_reset FAIL: compile failed ($work/compile.log)"
  status=1
else
  vvp -n "$work/sim" > "$work/run.log" 2>&1
  grep -E '^(MEASURE|TEST|INFO|  )' "$work/run.log"
  if passed "$work/run.log"; then
    echo "pnr gate: gate_edge_reset PASS"
  else
    echo "pnr gate: gate_edge_reset FAIL ($work/run.log)"
    status=1
  fi
fi

# ---- gate_top_edge: Verilator, the top-level environment on the netlist ----
vwork="$root/build/gate_top_edge"
rm -rf "$vwork"
mkdir -p "$vwork"
start=$(date +%s)
if ! (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "$jobs" -CFLAGS "-O1" --output-split 20000 \
      -f dv/builds/gate_top_edge.f "${macro_models[@]}" "$netlist" "${models[@]}" \
      --Mdir "$vwork" -o sim) > "$vwork/build.log" 2>&1; then
  echo "pnr gate: gate_top_edge $test_name FAIL: build failed ($vwork/build.log)"
  exit 1
fi
built=$(date +%s)
(cd "$root" && "$vwork/sim" +test="$test_name" +txns="$txns" +verilator+seed+"$seed" \
  +verilator+rand+reset+2) > "$vwork/run.log" 2>&1
done_t=$(date +%s)
grep -E '^(MEASURE|TEST)' "$vwork/run.log"
echo "pnr gate: gate_top_edge build $((built - start)) s, $test_name run $((done_t - built)) s"
if passed "$vwork/run.log"; then
  echo "pnr gate: gate_top_edge $test_name PASS"
else
  echo "pnr gate: gate_top_edge $test_name FAIL ($vwork/run.log)"
  status=1
fi
exit "$status"
