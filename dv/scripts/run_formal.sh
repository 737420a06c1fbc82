#!/usr/bin/env bash
# Run every SymbiYosys proof dv/formal/*/*.sby (each task of each file) in build/formal/, print
# PASS or FAIL per proof with its engine and wall time, and a closing count and total time. A
# proof that fails, cannot run or ends undecided (UNKNOWN, ERROR, TIMEOUT) counts as failed, and
# so does a file whose sby run exits non-zero. Each task is labelled by its mode: prove is a proof,
# bmc a bounded check (not a proof), cover a reachability check (every cover statement reached,
# not a proof); a task without a mode fails. The tasks of one file run in parallel, at most
# FORMAL_JOBS at a time (default: the number of cores).
# Usage: run_formal.sh [CELL...]   (folder names under dv/formal/, default: all)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
export TMPDIR=/tmp
timeout_s=${FORMAL_TIMEOUT:-900}
jobs_n=${FORMAL_JOBS:-$(nproc)}
for tool in sby yosys yosys-abc yices-smt2; do
  command -v "$tool" > /dev/null || { echo "FAIL  formal: $tool not found on PATH"; exit 2; }
done
files=()
if [ $# -eq 0 ]; then
  for f in dv/formal/*/*.sby; do [ -f "$f" ] && files+=("$f"); done
else
  for c in "$@"; do
    found=0
    for f in dv/formal/"$c"/*.sby; do [ -f "$f" ] && { files+=("$f"); found=1; }; done
    [ $found -eq 1 ] || { echo "FAIL  formal: no .sby file under dv/formal/$c"; exit 2; }
  done
fi
[ ${#files[@]} -gt 0 ] || { echo "FAIL  formal: no .sby file found"; exit 2; }
# First line of section $2 (no comment) of the configuration sby resolves for task $3 of file
# $1 (relative to its folder) that starts with $4 (any line when $4 is empty).
task_line() {
  (cd "$(dirname "$1")" && sby --dumpcfg "$(basename "$1")" $3 2>/dev/null) |
    awk -v k="$4" -v s="[$2]" '
      $0 == s {e = 1; next}
      /^\[/ {e = 0}
      !e || !NF || /^#/ {next}
      k == "" || index($0, k " ") == 1 {print; exit}'
}
mkdir -p build/formal
pass=0; fail=0
start_all=$(date +%s)
for f in "${files[@]}"; do
  dir=$(dirname "$f")
  name=$(basename "$f" .sby)
  # Results of an earlier run must not be read as this run's.
  rm -rf "build/formal/$name" "build/formal/${name}"_*
  tasks=$(cd "$dir" && sby --dumptasks "$name.sby" 2>/dev/null)
  if [ -z "$tasks" ]; then
    jobs=("$name")
    (cd "$dir" && timeout "$timeout_s" sby -f -j "$jobs_n" -d "$root/build/formal/$name" \
      "$name.sby" > "$root/build/formal/$name.log" 2>&1)
  else
    jobs=()
    for t in $tasks; do jobs+=("${name}_$t"); done
    (cd "$dir" && timeout "$timeout_s" sby -f -j "$jobs_n" --prefix "$root/build/formal/$name" \
      "$name.sby" > "$root/build/formal/$name.log" 2>&1)
  fi
  rc=$?
  for j in "${jobs[@]}"; do
    task="${j#"${name}"}"; task="${task#_}"
    engine=$(task_line "$f" engines "$task" "")
    mode=$(task_line "$f" options "$task" mode | awk '{print $2}')
    status=$(awk 'NR==1 {print $1}' "build/formal/$j/status" 2>/dev/null)
    secs=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' \
      "build/formal/$j/logfile.txt" 2>/dev/null | tail -n 1)
    case "$mode" in
      prove) kind="proof" ;;
      bmc) kind="bounded check (bmc, not a proof)" ;;
      cover) kind="cover check (reachability, not a proof)" ;;
      *) kind="no mode"; status="no mode in the .sby file" ;;
    esac
    info="$kind, ${engine:-no engine}, ${secs:-?} s"
    if [ "$status" = "PASS" ] && [ $rc -eq 0 ]; then
      pass=$((pass + 1)); echo "PASS  $j ($info)"
    else
      [ "$status" = "PASS" ] && status="PASS but sby exit code $rc"
      fail=$((fail + 1))
      echo "FAIL  $j ($info): ${status:-no status} (log: build/formal/$name.log)"
    fi
  done
done
echo "$pass passed, $fail failed, $(($(date +%s) - start_all)) s"
[ $fail -eq 0 ]
