#!/usr/bin/env bash
# Mutation run: apply each one-line fault of dv/mutants/mutants.tsv to its own copy of the tracked
# tree, build the row's simulation build there (the smallest build holding its line) with the
# Makefile's flags and run the row's test. Every build named by the rows is first built on an
# unmutated copy and each of its tests run there; they must pass. The jobs (one per unmutated
# build, one per mutant, a mutant after its build's unmutated job) run in parallel, MUT_PAR at a
# time, through a generated makefile. Per mutant:
#   KILLED    the test printed TEST FAILED, or an assertion, $error or $fatal stopped it (the
#             benches' cycle watchdogs print TEST FAILED);
#   SURVIVED  the test printed exactly one TEST PASSED and nothing stopped it;
#   INVALID   the table is stale (old text not exactly once on its line), the build failed, the
#             test ran into the wall-clock limit, crashed or printed no TEST line.
# A survivor with a proof dv/mutants/equiv/<id>.f is proved at once: the flattened top of that
# file list from the product sources (gold) and from the mutated copy (gate), registers matched
# by name, every matched signal proved by SAT (Yosys equiv_make, equiv_simple, equiv_induct,
# equiv_status -assert). A survivor whose note starts with "waiver:" is waived (at most two
# rows); one whose note starts with "known issue:" and whose id doc/known_issues.rst names is a
# listed survivor.
# Prints one line per row, the counts and the run's wall and CPU time and the load average.
# Exits non-zero when a row fails to run (its unmutated test fails, a file is missing, the build
# fails, the wall-clock limit, a failed or undecided proof that is not a waiver's), when a row
# the table has as killed now survives, when a survivor is neither proved, waived nor listed, or
# when more than two rows are waived.
# The status column is written from the run: the table with the new statuses goes to
# build/mutants/mutants.tsv, and with MUT_UPDATE=1 into dv/mutants/mutants.tsv (rows not run keep
# theirs). Before the run the rows are moved to the lines that now hold their old text
# (mutant_lines.py --fix on a copy of the table); a row whose line is gone is invalid, and one
# whose test is a known failure is skipped. With MUT_UPDATE=1 the moved line numbers are written.
# C++ compiles go through ccache (Verilator's OBJCACHE; cache in build/ccache), so a mutant
# compiles only the C++ units that its line changes; the C++ output is cut into MUT_GROUPS units.
# Usage: run_mutants.sh [ID...]   (default: every row)
# Environment: MUT_PAR (jobs at a time, at most 4; default the cores, up to 4), MUT_JOBS (compile
# jobs per build, default the cores over MUT_PAR), MUT_GROUPS (C++ units per build, 8),
# MUT_UPDATE, MUT_REPORT=1 (no runs: report what the last run left in build/mutants),
# MUT_CCACHE=0 (no ccache), TEST_TIMEOUT (seconds per test, 1800; a mutant's test gets at least
# 20 times the wall time of its unmutated run, so that the bench's cycle watchdog, not the wall
# clock, ends a mutant that only runs slower), BUILD_TIMEOUT (seconds per build, 3600),
# PROOF_TIMEOUT (seconds per proof, 600).
set -u

# Wait until MemAvailable reaches $1 MB.
wait_mem() {
  local need=$1 avail
  while true; do
    avail=$(awk '/^MemAvailable:/ {print int($2 / 1024)}' /proc/meminfo)
    [ "$avail" -ge "$need" ] && return 0
    sleep 20
  done
}

# Copy the tracked tree (working copies of the tracked files) to $1.
copy_tree() {
  rm -rf "$1" && mkdir -p "$1"
  (cd "$root" && git ls-files -z | tar --null -T - -cf -) | tar -xf - -C "$1"
}

# Build $2 in copy $1; log to $3. Returns non-zero on a build error or time-out.
# --output-groups only sets how many C++ units the build compiles (for ccache); the simulation
# flags are the Makefile's, without code coverage (COV=0: the build is build/nocov/<build>).
build_in() {
  local need=$mem_small
  [[ $2 =~ $large_re ]] && need=$mem_large
  [ "$2" = common ] && need=$mem_common
  wait_mem $((mem_reserve + need))
  timeout "$build_timeout" make -s -C "$1" build B="$2" COV=0 JOBS="$jobs" \
    VERILATOR="verilator --output-groups $groups $pch_args" > "$3" 2>&1
}

# Run test "$3" (name and plusargs) of build $2 in copy $1 with a wall-clock limit of $5 seconds;
# log to $4, wall time to $4.time. Prints the verdict: PASSED, FAILED (a kill) or
# INVALID:<reason>.
run_in() {
  local dir=$1 b=$2 t args rc limit=$5 t0
  read -r t args <<< "$3"
  t0=$(date +%s)
  # shellcheck disable=SC2086
  (cd "$dir" && timeout "$limit" "build/nocov/$b/sim" +test="$t" +verilator+seed+1 \
    +verilator+rand+reset+2 $args) > "$4" 2>&1
  rc=$?
  echo $(($(date +%s) - t0)) > "$4.time"
  local npass nfail nerr
  npass=$(grep -c '^TEST PASSED' "$4")
  nfail=$(grep -c '^TEST FAILED' "$4")
  nerr=$(grep -c -e '%Error' -e '%Fatal' -e 'Assertion failed' "$4")
  if [ "$rc" -eq 124 ]; then
    echo "INVALID:wall-clock limit of ${limit} s"
  elif [ "$nfail" -gt 0 ]; then
    echo FAILED
  elif [ "$nerr" -gt 0 ] && { [ "$rc" -ne 0 ] || [ "$npass" -gt 0 ]; }; then
    echo FAILED
  elif [ "$rc" -ne 0 ]; then
    echo "INVALID:exit $rc without TEST FAILED or an assertion"
  elif [ "$npass" -eq 1 ]; then
    echo PASSED
  else
    echo "INVALID:$npass TEST PASSED lines"
  fi
}

# The source files of file list $1 (paths relative to the repository root), comments and blank
# lines left out, each "-f <list>" line replaced by the sources of that list.
expand_f() {
  local l
  grep -v '^#' "$1" | awk 'NF' | while read -r l; do
    if [[ $l == "-f "* ]]; then
      expand_f "$root/${l#-f }"
    else
      echo "$l"
    fi
  done
}

# Equivalence proof of mutant $1 (copy in $2) from dv/mutants/equiv/$1.f; log to $3.
prove_in() {
  local id=$1 tree=$2 log=$3 list top d side
  list=$root/dv/mutants/equiv/$id.f
  top=$(awk '$1 == "#" && $2 == "top:" {print $3}' "$list")
  [ -n "$top" ] || { echo "no '# top:' line in $list" > "$log"; return 1; }
  d=$work/$id/proof
  mkdir -p "$d"
  # A line "-f <list>" names one of the product's file lists, whose sources are read in its
  # place, so that the proof follows the unit's own list when files are added to it.
  expand_f "$list" | sed "s#^#$root/#" > "$d/gold.f"
  expand_f "$list" | sed "s#^#$tree/#" > "$d/gate.f"
  for side in gold gate; do
    printf '%s\n' "read_slang -f $d/$side.f --top $top" "hierarchy -top $top" "proc" \
      "flatten" "memory_map" "opt_clean" "rename $top $side" "design -stash $side"
  done > "$d/proof.ys"
  printf '%s\n' "design -copy-from gold -as gold gold" "design -copy-from gate -as gate gate" \
    "equiv_make gold gate equiv" "hierarchy -top equiv" "equiv_simple" "equiv_induct" \
    "equiv_status -assert" >> "$d/proof.ys"
  timeout "$proof_timeout" yosys -q -l "$log" "$d/proof.ys" > "$d/yosys.out" 2>&1
}

# Job "base <build>": the unmutated copy and build, then each of the build's tests in turn.
# The unmutated build stays for reruns by hand; it also fills the C++ cache for the mutants.
base_job() {
  local b=$1 dir t key v t0
  dir=$work/base/$b
  t0=$(date +%s)
  copy_tree "$dir"
  if build_in "$dir" "$b" "$dir/build.log"; then
    touch "$dir/.built"
  else
    touch "$dir/.failed"
  fi
  echo "build $(($(date +%s) - t0)) s" > "$dir/times"
  awk -F'\t' -v b="$b" '$1 == b {print $2}' "$work/base/pairs.tsv" | while read -r t; do
    key=$(echo "${b}__${t}" | tr -c 'A-Za-z0-9_.=+\n-' '_')
    if [ -f "$dir/.built" ]; then
      v=$(run_in "$dir" "$b" "$t" "$work/base/$key.log" "$test_timeout")
    else
      v="INVALID:unmutated build failed ($dir/build.log)"
    fi
    echo "$v" > "$work/base/$key.res"
    echo "run_mutants: unmutated $b $t: ${v%%:*} ($(cat "$work/base/$key.log.time" \
      2>/dev/null || echo 0) s)"
  done
  echo "run_mutants: unmutated build $b: $(cat "$dir/times")"
}

# Job "mutant <id>": copy, substitute, build, run, and prove a survivor that has a proof;
# verdict to $work/<id>/result, times to $work/<id>/times.
mutant_job() {
  local id=$1 row file line class old new b t status note dir v t0 t1 t2
  row=$(awk -F'\t' -v i="$id" '$1 == i' "$work/rows.tsv")
  IFS=$'\t' read -r _ file line class old new b t status note <<< "$row"
  dir=$work/$id
  mkdir -p "$dir"
  t0=$(date +%s)
  if [ -f "$work/base/$b/.failed" ]; then
    echo "INVALID:unmutated build of $b failed" > "$dir/result"
    return 0
  fi
  copy_tree "$dir/tree"
  # The line must still hold the old text exactly once, or the table is stale.
  if ! python3 "$work/subst.py" "$dir/tree/$file" "$line" "$old" "$new"; then
    if grep -qx "$id" "$work/gone.txt"; then
      echo "INVALID:line gone (old text not on exactly one line of $file; redraw with" \
        "dv/scripts/draw_mutants.py)" > "$dir/result"
      return 0
    fi
    echo "INVALID:stale table ($file:$line does not hold the old text exactly once)" \
      > "$dir/result"
    return 0
  fi
  if ! build_in "$dir/tree" "$b" "$dir/build.log"; then
    echo "INVALID:build failed or timed out ($dir/build.log)" > "$dir/result"
    echo "build $(($(date +%s) - t0)) s" > "$dir/times"
    return 0
  fi
  t1=$(date +%s)
  # The limit: TEST_TIMEOUT, or 20 times the unmutated run's wall time when that is longer.
  local key limit base_s
  key=$(echo "${b}__${t}" | tr -c 'A-Za-z0-9_.=+\n-' '_')
  base_s=$(cat "$work/base/$key.log.time" 2>/dev/null || echo 0)
  limit=$test_timeout
  [ $((20 * base_s)) -le "$limit" ] || limit=$((20 * base_s))
  v=$(run_in "$dir/tree" "$b" "$t" "$dir/test.log" "$limit")
  t2=$(date +%s)
  echo "build $((t1 - t0)) s, test $((t2 - t1)) s" > "$dir/times"
  # The build output is large; the logs stay.
  rm -rf "$dir/tree/build/nocov/$b"
  if [ "$v" = PASSED ] && [ -f "$root/dv/mutants/equiv/$id.f" ]; then
    if prove_in "$id" "$dir/tree" "$dir/proof.log"; then
      v=EQUIVALENT
    else
      v="PROOF_FAILED:proof not decided equivalent ($dir/proof.log)"
    fi
    echo "proof $(($(date +%s) - t2)) s" >> "$dir/times"
  fi
  echo "$v" > "$dir/result"
  echo "run_mutants: $id ${v%%:*} ($(paste -sd ' ' "$dir/times"))"
}

# The whole run is one function, read in full before it starts; the jobs run a copy of this file
# taken at the start, so an edit of it during a run does not change the run.
main() {
root=$(cd "$(dirname "$0")/../.." && pwd)
script=$root/dv/scripts/run_mutants.sh
cd "$root" || exit 2
export TMPDIR=/tmp
table=dv/mutants/mutants.tsv
cores=$(nproc)
par=${MUT_PAR:-$cores}
[ "$par" -ge 1 ] || par=1
[ "$par" -le 4 ] || par=4
jobs=${MUT_JOBS:-$((cores / par))}
[ "$jobs" -ge 1 ] || jobs=1
export jobs
export groups=${MUT_GROUPS:-8}
export pch_args=""
export test_timeout=${TEST_TIMEOUT:-1800}
export build_timeout=${BUILD_TIMEOUT:-3600}
export proof_timeout=${PROOF_TIMEOUT:-600}
report_only=${MUT_REPORT:-0}
# A build starts only when 4 GB stay free for the others on the machine beside its peak
# (MB): the common-cell bench peaked at 0.3 GB, a router unit bench at 1.5 GB for Verilator
# alone; other builds are taken at 2.5 GB, the 16-router builds at 7 GB.
export mem_reserve=4000
export mem_common=500
export mem_small=2500
export mem_large=7000
export large_re='^(top_server|top_server_sync|mesh_server)$'
export work=$root/build/mutants
export root
mkdir -p "$work"
[ -f "$table" ] || { echo "run_mutants: missing $table"; exit 2; }
for tool in verilator yosys python3 timeout make git tar; do
  command -v "$tool" > /dev/null || { echo "run_mutants: $tool not found"; exit 2; }
done
if [ "${MUT_CCACHE:-1}" != 0 ]; then
  command -v ccache > /dev/null || {
    echo "run_mutants: ccache not found (Debian package ccache; MUT_CCACHE=0 runs without it)"
    exit 2
  }
  export OBJCACHE=ccache
  # Verilator's precompiled header, compiled in two copies of the tree, gave two different
  # files, so every C++ unit that reads it would miss the cache: the units read the headers
  # themselves instead (the PCH is still made, and not used).
  export pch_args="-MAKEFLAGS VK_PCH_I_FAST= -MAKEFLAGS VK_PCH_I_SLOW="
  export CCACHE_DIR=$root/build/ccache
  export CCACHE_BASEDIR=$root
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-4G}
fi
echo "run_mutants: $cores cores, $par jobs at a time, $jobs compile jobs per build; load" \
  "average $(cut -d' ' -f1-3 /proc/loadavg), $(awk '/^MemAvailable:/ {
  printf "%.1f", $2 / 1048576}' /proc/meminfo) GB available"

# Line numbers move whenever the RTL changes: the run uses a copy of the table whose rows are
# moved to the one line of their file that holds their exact old text
# (dv/scripts/mutant_lines.py --fix, no base). A row whose old text is on no line (GONE) or on
# several (AMBIGUOUS) keeps its number, fails the substitution and is reported invalid; it is
# redrawn with dv/scripts/draw_mutants.py.
cp "$table" "$work/table.tsv"
python3 dv/scripts/mutant_lines.py --fix --table "$work/table.tsv" > "$work/lines.txt" 2>&1
grep -E '^M[0-9]+ (MOVED|GONE|AMBIGUOUS)' "$work/lines.txt" | sed 's/^/run_mutants: /'
awk '$2 == "GONE" || $2 == "AMBIGUOUS" {print $1}' "$work/lines.txt" > "$work/gone.txt"
# Table rows without comments: id file line class old new build test status note
rows=$(grep -v '^#' "$work/table.tsv" | awk -F'\t' 'NF')
bad=$(echo "$rows" | awk -F'\t' '{e = 0; for (i = 1; i <= 9; i++) if ($i == "") e = 1}
  $3 !~ /^[0-9]+$/ || $9 !~ /^(not run|killed|survived|equivalent|waived|invalid)$/ {e = 1}
  NF < 9 || NF > 10 || e {print "  " $1}')
if [ -n "$bad" ]; then
  echo "run_mutants: unparsed table rows (need 9 non-empty tab-separated fields, a line"
  echo "number, a status of: not run, killed, survived, equivalent, waived, invalid; a note):"
  echo "$bad"
  exit 2
fi
ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(echo "$rows" | awk -F'\t' '{print $1}')
fi
for id in "${ids[@]}"; do
  echo "$rows" | awk -F'\t' -v i="$id" '$1 == i {f = 1} END {exit !f}' \
    || { echo "run_mutants: no row $id"; exit 2; }
  [ -f "$(echo "$rows" | awk -F'\t' -v i="$id" '$1 == i {print "dv/builds/" $7 ".f"}')" ] \
    || { echo "run_mutants: $id: build file of its row missing"; exit 2; }
done
# A row whose test is a known failure (dv/tests/known_failures.list) is not run: its unit's
# tests do not pass, so no verdict could be drawn. It is reported as skipped.
known=$(sed -e 's/#.*//' dv/tests/known_failures.list 2>/dev/null | awk 'NF >= 2 {print $1, $2}')
skipped=()
run_ids=()
for id in "${ids[@]}"; do
  pair=$(echo "$rows" | awk -F'\t' -v i="$id" '$1 == i {split($8, t, " "); print $7, t[1]}')
  if [ -n "$known" ] && grep -qxF "$pair" <<< "$known"; then
    skipped+=("$id")
    echo "run_mutants: $id skipped: its test ($pair) is a known failure"
  else
    run_ids+=("$id")
  fi
done
ids=("${run_ids[@]}")
: > "$work/ids.txt"
[ ${#ids[@]} -eq 0 ] || printf '%s\n' "${ids[@]}" > "$work/ids.txt"
# No result of an earlier run may stand for this one.
if [ "$report_only" != 1 ]; then
  for id in "${ids[@]}"; do rm -rf "${work:?}/$id"; done
fi
echo "$rows" > "$work/rows.tsv"

# Substitution of one line: the old text must occur there exactly once.
cat > "$work/subst.py" <<'EOF'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as f:
    lines = f.readlines()
if not 1 <= line <= len(lines) or lines[line - 1].count(old) != 1:
    sys.exit(1)
lines[line - 1] = lines[line - 1].replace(old, new)
with open(path, "w") as f:
    f.writelines(lines)
EOF

if [ "$report_only" != 1 ]; then
  rm -rf "$work/base"
  mkdir -p "$work/base"
  while read -r id; do
    awk -F'\t' -v i="$id" '$1 == i {print $7 "\t" $8}' "$work/rows.tsv"
  done < "$work/ids.txt" | awk '!seen[$0]++' > "$work/base/pairs.tsv"
  # The job graph: each mutant after its build's unmutated job. The builds come longest first,
  # each followed by its mutants, so that the long builds start first and their mutants as soon
  # as their unmutated tests have passed: first the builds of long_first (the longest unmutated
  # builds of the full run on 2026-12-20, longest first), then the others in table order.
  cp "$script" "$work/run_mutants.sh"
  long_first="router_smoke_ep router_edge ini_ni_smoke adapter_128_128_async adapter_smoke
    regblock_edge adapter_128_64_sync tgt_ni_smoke rob_smoke_ep"
  awk -F'\t' -v l="$long_first" 'BEGIN {n = split(l, f, " "); for (i = 1; i <= n; i++)
    rank[f[i]] = i} !seen[$1]++ {print ($1 in rank ? rank[$1] : 100), NR, $1}' \
    "$work/base/pairs.tsv" | sort -k1,1n -k2,2n | awk '{print $3}' > "$work/build_order.txt"
  {
    echo "SHELL := /bin/bash"
    printf 'all:'
    while read -r b; do
      printf ' base-%s' "$b"
      awk -F'\t' -v b="$b" 'NR == FNR {want[$1]; next} ($1 in want) && $7 == b {
        printf " mutant-%s", $1}' "$work/ids.txt" "$work/rows.tsv"
    done < "$work/build_order.txt"
    echo
    awk -F'\t' '!seen[$1]++ {printf "base-%s:\n\t@bash %s/run_mutants.sh --job base %s\n",
      $1, ENVIRON["work"], $1}' "$work/base/pairs.tsv"
    while read -r id; do
      awk -F'\t' -v i="$id" '$1 == i {printf "mutant-%s: base-%s\n", i, $7}' "$work/rows.tsv"
      printf '\t@bash %s/run_mutants.sh --job mutant %s\n' "$work" "$id"
    done < "$work/ids.txt"
  } > "$work/jobs.mk"
  make -s -k -j "$par" -f "$work/jobs.mk" all
fi

# Report, and the table with the statuses of this run.
killed=0; survived=0; equiv=0; waived=0; listed=0; invalid=0; notrun=0; failures=0
: > "$work/status.tsv"
while read -r id; do
  row=$(awk -F'\t' -v i="$id" '$1 == i' "$work/rows.tsv")
  IFS=$'\t' read -r _ file line class old new b t status note <<< "$row"
  key=$(echo "${b}__${t}" | tr -c 'A-Za-z0-9_.=+\n-' '_')
  base=$(cat "$work/base/$key.res" 2>/dev/null || echo "INVALID:no unmutated result")
  res=$(cat "$work/$id/result" 2>/dev/null || echo "NOT RUN")
  msg=""
  fail=0
  if [ "$res" = "NOT RUN" ]; then
    verdict="NOT RUN"; new_status="not run"; notrun=$((notrun + 1)); fail=1
  elif [ "$base" != PASSED ]; then
    verdict=INVALID; new_status=invalid; invalid=$((invalid + 1))
    msg="unmutated test did not pass: ${base#INVALID:}"; fail=1
  else
    case $res in
      FAILED) verdict=KILLED; new_status=killed; killed=$((killed + 1)) ;;
      EQUIVALENT)
        verdict=EQUIVALENT; new_status=equivalent; equiv=$((equiv + 1))
        msg="survived; proved equivalent (dv/mutants/equiv/$id.f)" ;;
      PASSED | PROOF_FAILED:*)
        new_status=survived
        [[ $res == PROOF_FAILED:* ]] && msg="${res#PROOF_FAILED:}; "
        if [[ $note == waiver:* ]]; then
          verdict=WAIVED; new_status=waived; waived=$((waived + 1)); msg+=$note
        elif [[ $res == PROOF_FAILED:* ]]; then
          verdict=INVALID; new_status=invalid; invalid=$((invalid + 1))
          msg="survived; $msg"; fail=1
        elif [[ $note == "known issue:"* ]] && grep -qw "$id" doc/known_issues.rst; then
          verdict=SURVIVED; survived=$((survived + 1)); listed=$((listed + 1))
          msg="listed in the known issues: ${note#known issue: }"
        else
          verdict=SURVIVED; survived=$((survived + 1)); fail=1
          msg="survivor with no proof, waiver or known-issue listing"
        fi
        # A fault the tests caught before and miss now fails the run, listed or not.
        if [ "$status" = killed ]; then
          msg="killed in the table, not now; $msg"; fail=1
        fi ;;
      *)
        verdict=INVALID; new_status=invalid; invalid=$((invalid + 1))
        msg=${res#INVALID:}; fail=1 ;;
    esac
  fi
  times=$(paste -sd ' ' "$work/$id/times" 2>/dev/null | sed 's/ proof/, proof/')
  printf '%-4s %-10s %-9s %-22s %s %s%s\n' "$id" "$verdict" "$class" "$b" "$t" \
    "${msg:+($msg) }" "${times:+[$times]}"
  printf '%s\t%s\n' "$id" "$new_status" >> "$work/status.tsv"
  failures=$((failures + fail))
done < "$work/ids.txt"
# The table with this run's statuses (the rows not selected keep theirs).
awk -F'\t' -v OFS='\t' 'NR == FNR {s[$1] = $2; next}
  !/^#/ && ($1 in s) {$9 = s[$1]} {print}' "$work/status.tsv" "$work/table.tsv" \
  > "$work/mutants.tsv"
if [ "${MUT_UPDATE:-0}" = 1 ]; then
  cp "$work/mutants.tsv" "$table"
  echo "run_mutants: statuses written to $table"
fi
total=$(wc -l < "$work/ids.txt")
echo "run_mutants: $total mutants: $killed killed, $survived survived ($listed of them listed" \
  "as known issues), $waived waived, $invalid invalid, $equiv proved equivalent, $notrun not" \
  "run, ${#skipped[@]} skipped (known failure)"
if [ "$waived" -gt 2 ]; then
  echo "run_mutants: $waived rows waived, at most 2 allowed"
  failures=$((failures + 1))
fi
# Wall time of this script; CPU time of this shell and every process it waited for.
local cpu
# times runs in this shell (not in a command substitution, whose children would be none).
times > "$work/times.txt"
cpu=$(awk 'NR == 2 {print "children user " $1 ", system " $2}' "$work/times.txt")
echo "run_mutants: wall $SECONDS s; CPU $cpu; load average at the end" \
  "$(cut -d' ' -f1-3 /proc/loadavg)"
if [ "$failures" -gt 0 ]; then
  echo "MUTANTS FAILED: $failures rows not accounted for"
  exit 1
fi
echo "MUTANTS PASSED"
}

# One compound command, parsed in full before it runs (the run may outlast an edit of this file).
{
  if [ "${1:-}" = --job ]; then
    # A job's builds plan their own compile jobs: they must not join the job graph's jobserver.
    unset MAKEFLAGS MFLAGS MAKELEVEL
    case ${2:-} in
      base) base_job "$3" ;;
      mutant) mutant_job "$3" ;;
      *) echo "run_mutants: unknown job ${2:-}"; exit 2 ;;
    esac
    exit 0
  fi
  main "$@"
  exit $?
}
