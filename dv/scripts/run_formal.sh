#!/usr/bin/env bash
# Run every SymbiYosys proof dv/formal/*/*.sby (each task of each file) in build/formal/, print
# PASS or FAIL per proof and a closing count. A proof that fails, cannot run or ends undecided
# (UNKNOWN, ERROR, TIMEOUT) counts as failed. A task whose name starts with bmc is a bounded
# check, not a proof, and is labelled so.
# Usage: run_formal.sh [CELL...]   (folder names under dv/formal/, default: all)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
export TMPDIR=/tmp
timeout_s=${FORMAL_TIMEOUT:-900}
for tool in sby yosys yosys-abc yices-smt2; do
  command -v "$tool" > /dev/null || { echo "FAIL  formal: $tool not found on PATH"; exit 2; }
done
files=()
if [ $# -eq 0 ]; then
  for f in dv/formal/*/*.sby; do [ -f "$f" ] && files+=("$f"); done
else
  for c in "$@"; do for f in dv/formal/"$c"/*.sby; do [ -f "$f" ] && files+=("$f"); done; done
fi
[ ${#files[@]} -gt 0 ] || { echo "FAIL  formal: no .sby file found"; exit 2; }
mkdir -p build/formal
pass=0; fail=0
for f in "${files[@]}"; do
  dir=$(dirname "$f")
  name=$(basename "$f" .sby)
  tasks=$(cd "$dir" && sby --dumptasks "$name.sby" 2>/dev/null)
  if [ -z "$tasks" ]; then
    jobs=("$name")
    (cd "$dir" && timeout "$timeout_s" sby -f -d "$root/build/formal/$name" "$name.sby" \
      > "$root/build/formal/$name.log" 2>&1)
  else
    jobs=()
    for t in $tasks; do jobs+=("${name}_$t"); done
    (cd "$dir" && timeout "$timeout_s" sby -f --prefix "$root/build/formal/$name" "$name.sby" \
      > "$root/build/formal/$name.log" 2>&1)
  fi
  for j in "${jobs[@]}"; do
    status=$(awk 'NR==1 {print $1}' "build/formal/$j/status" 2>/dev/null)
    kind="proof"
    case "$j" in *_bmc*) kind="bounded check (bmc, not a proof)";; esac
    if [ "$status" = "PASS" ]; then
      pass=$((pass + 1)); echo "PASS  $j ($kind)"
    else
      fail=$((fail + 1)); echo "FAIL  $j ($kind): ${status:-no status} (log: build/formal/$name.log)"
    fi
  done
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
