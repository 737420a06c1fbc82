#!/usr/bin/env bash
# Mutation run: apply each one-line fault of dv/mutants/mutants.tsv to its own copy of the tracked
# tree, build the row's simulation build there with the Makefile's flags and run the row's test.
# Each build and test named in the table also runs once on an unmutated copy and must pass.
# Per mutant:
#   KILLED    the test printed TEST FAILED, or an assertion, $error or $fatal stopped it;
#   SURVIVED  the test printed exactly one TEST PASSED and nothing stopped it;
#   INVALID   the table is stale (old text not exactly once on its line), the build failed, the
#             test timed out, crashed or printed no TEST line.
# A row marked equivalent also runs its proof dv/mutants/eqy/<id>.eqy, which must pass.
# Prints one line per mutant and a closing count; exits non-zero if any row is invalid, a row
# marked killed survived, a survivor is neither proved equivalent nor waived, or more than two
# rows are waived.
# Usage: run_mutants.sh [ID...]   (default: every row)
# Environment: MUT_REPORT=1 (no runs: report the results the last runs left in build/mutants;
# a row without a result is NOT RUN and fails), MUT_PAR (mutants at a time, at most 2),
# MUT_JOBS (compile jobs per build, 2),
# TEST_TIMEOUT (seconds per test, 900), BUILD_TIMEOUT (seconds per build, 3600), EQY_TIMEOUT
# (seconds per proof, 10800: the M27 proof took more than an hour on a loaded machine).
set -u
# The whole run is one function, read in full before it starts, so an edit of this file
# during a run does not change the run.
main() {
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
export TMPDIR=/tmp
table=dv/mutants/mutants.tsv
par=${MUT_PAR:-2}
[ "$par" -le 2 ] || par=2
export jobs=${MUT_JOBS:-2}
export test_timeout=${TEST_TIMEOUT:-900}
export build_timeout=${BUILD_TIMEOUT:-3600}
export eqy_timeout=${EQY_TIMEOUT:-10800}
# A build starts only when 4 GB stay free for the others on the machine beside its peak
# (MB): the common-cell bench peaked at 0.3 GB, a router unit bench at 1.5 GB for Verilator
# alone; other builds are taken at 2.5 GB, the 16-router builds at 7 GB.
export mem_reserve=4000
export mem_common=500
export mem_small=2500
export mem_large=7000
export large_re='^(top_server|top_server_sync|mesh_server)$'
export work=$root/build/mutants
mkdir -p "$work"
[ -f "$table" ] || { echo "run_mutants: missing $table"; exit 2; }

# Table rows without comments: id file line class old new build test status reason
rows=$(grep -v '^#' "$table" | awk -F'\t' 'NF' )
bad=$(echo "$rows" | awk -F'\t' '{e = 0; for (i = 1; i <= 9; i++) if ($i == "") e = 1}
  NF < 9 || NF > 10 || e {print "  " $1}')
if [ -n "$bad" ]; then
  echo "run_mutants: unparsed table rows (need 9 non-empty tab-separated fields and a reason):"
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
done
printf '%s\n' "${ids[@]}" > "$work/ids.txt"
report_only=${MUT_REPORT:-0}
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
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$1"
}

# Build $2 in copy $1; log to $3. Returns non-zero on a build error or time-out.
build_in() {
  local need=$mem_small
  [[ $2 =~ $large_re ]] && need=$mem_large
  [ "$2" = common ] && need=$mem_common
  wait_mem $((mem_reserve + need))
  timeout "$build_timeout" make -s -C "$1" build B="$2" JOBS="$jobs" > "$3" 2>&1
}

# Run test "$3" (name and plusargs) of build $2 in copy $1; log to $4. Prints the verdict:
# PASSED, FAILED (a kill) or INVALID:<reason>.
run_in() {
  local dir=$1 b=$2 t args rc
  read -r t args <<< "$3"
  (cd "$dir" && timeout "$test_timeout" "build/$b/sim" +test="$t" +verilator+seed+1 \
    +verilator+rand+reset+2 $args) > "$4" 2>&1
  rc=$?
  local npass nfail nerr
  npass=$(grep -c '^TEST PASSED' "$4")
  nfail=$(grep -c '^TEST FAILED' "$4")
  nerr=$(grep -c -e '%Error' -e '%Fatal' -e 'Assertion failed' "$4")
  if [ "$rc" -eq 124 ]; then
    echo "INVALID:wall-clock time-out"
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

# Unmutated run of one "<build>\t<test>" pair: result to $work/base/<key>.res
base_one() {
  local b=$1 t=$2 key dir v
  key=$(echo "${b}__${t}" | tr -c 'A-Za-z0-9_.=+\n-' '_')
  dir=$work/base/$b
  # One copy and build per build; the tests of one build run in turn in one job.
  if [ ! -f "$dir/.built" ]; then
    copy_tree "$dir"
    if build_in "$dir" "$b" "$dir/build.log"; then
      touch "$dir/.built"
    else
      echo "INVALID:unmutated build failed ($dir/build.log)" > "$work/base/$key.res"
      return 0
    fi
  fi
  v=$(run_in "$dir" "$b" "$t" "$work/base/$key.log")
  echo "$v" > "$work/base/$key.res"
}

# Mutant $1: copy, substitute, build, run; verdict to $work/<id>/result
mutant_one() {
  local id=$1 row file line class old new b t status reason dir v
  row=$(awk -F'\t' -v i="$id" '$1 == i' "$work/rows.tsv")
  IFS=$'\t' read -r _ file line class old new b t status reason <<< "$row"
  dir=$work/$id
  copy_tree "$dir/tree"
  # The line must still hold the old text exactly once, or the table is stale.
  if ! python3 "$work/subst.py" "$dir/tree/$file" "$line" "$old" "$new"; then
    echo "INVALID:stale table ($file:$line does not hold the old text exactly once)" \
      > "$dir/result"
    return 0
  fi
  if ! build_in "$dir/tree" "$b" "$dir/build.log"; then
    echo "INVALID:build failed or timed out ($dir/build.log)" > "$dir/result"
    return 0
  fi
  v=$(run_in "$dir/tree" "$b" "$t" "$dir/test.log")
  # The build output is large; the logs stay.
  rm -rf "$dir/tree/build/$b"
  echo "$v" > "$dir/result"
}
# The unmutated runs of one build, in turn.
base_group() {
  local b t
  awk -F'\t' -v b="$1" '$1 == b {print $2}' "$work/base/pairs.tsv" \
    | while read -r t; do base_one "$1" "$t"; done
}
export -f wait_mem copy_tree build_in run_in base_one mutant_one base_group

if [ "$report_only" != 1 ]; then
# One queue of jobs, at most two at a time: per build, first its unmutated run, then its mutants.
# Builds go in the order of their first row in the table. The unmutated result is checked when
# the results are reported, so a mutant may build while its unmutated run is still going.
rm -rf "$work/base"
mkdir -p "$work/base"
while read -r id; do
  awk -F'\t' -v i="$id" '$1 == i {print $7 "\t" $8}' "$work/rows.tsv"
done < "$work/ids.txt" | awk '!seen[$0]++' > "$work/base/pairs.tsv"
while read -r b; do
  echo "base_group $b"
  while read -r id; do
    awk -F'\t' -v i="$id" -v b="$b" '$1 == i && $7 == b {print "mutant_one " i}' \
      "$work/rows.tsv"
  done < "$work/ids.txt"
done < <(awk -F'\t' '!seen[$1]++ {print $1}' "$work/base/pairs.tsv") > "$work/jobs.txt"
xargs -P "$par" -L 1 bash -c '"$1" "$2"' _ < "$work/jobs.txt"
fi

# Report
killed=0; survived=0; equiv=0; waived=0; invalid=0; failures=0
while read -r id; do
  row=$(awk -F'\t' -v i="$id" '$1 == i' "$work/rows.tsv")
  IFS=$'\t' read -r _ file line class old new b t status reason <<< "$row"
  key=$(echo "${b}__${t}" | tr -c 'A-Za-z0-9_.=+\n-' '_')
  base=$(cat "$work/base/$key.res" 2>/dev/null || echo "INVALID:no unmutated result")
  res=$(cat "$work/$id/result" 2>/dev/null || echo "INVALID:no result")
  if [ ! -f "$work/$id/result" ] && [ "$report_only" = 1 ]; then
    base=PASSED
    res="INVALID:NOT RUN"
  fi
  note=""
  if [ "$base" != PASSED ]; then
    verdict=INVALID
    note="unmutated test did not pass: ${base#INVALID:}"
  elif [[ $res == INVALID:* ]]; then
    verdict=INVALID
    note=${res#INVALID:}
  elif [ "$res" = FAILED ]; then
    verdict=KILLED
  else
    verdict=SURVIVED
  fi
  case $verdict in
    INVALID) invalid=$((invalid + 1)); failures=$((failures + 1)) ;;
    KILLED)
      killed=$((killed + 1))
      [ "$status" = killed ] || { failures=$((failures + 1)); note="table says $status"; } ;;
    SURVIVED)
      survived=$((survived + 1))
      case $status in
        equivalent)
          proof=dv/mutants/eqy/$id.eqy
          if [ ! -f "$proof" ]; then
            failures=$((failures + 1)); note="equivalence proof $proof missing"
          elif [ "$report_only" = 1 ]; then
            failures=$((failures + 1)); note="report only: proof $proof not run"
          elif (cd "$root" && rm -rf "$work/eqy_$id" &&
            timeout "$eqy_timeout" eqy -j 2 -d "$work/eqy_$id" "$proof" \
              > "$work/$id/eqy.log" 2>&1); then
            equiv=$((equiv + 1)); note="proved equivalent ($proof)"
          else
            failures=$((failures + 1)); note="equivalence proof failed ($work/$id/eqy.log)"
          fi ;;
        waived) waived=$((waived + 1)); note="waived: $reason" ;;
        *) failures=$((failures + 1)); note="survivor with no test, proof or waiver" ;;
      esac ;;
  esac
  printf '%-4s %-9s %-10s %-22s %s %s\n' "$id" "$verdict" "$class" "$b" "$t" \
    "${note:+($note)}"
done < "$work/ids.txt"
total=$(wc -l < "$work/ids.txt")
echo "run_mutants: $total mutants: $killed killed, $survived survived ($equiv proved equivalent," \
  "$waived waived), $invalid invalid"
if [ "$waived" -gt 2 ]; then
  echo "run_mutants: $waived rows waived, at most 2 allowed"
  failures=$((failures + 1))
fi
if [ "$failures" -gt 0 ]; then
  echo "MUTANTS FAILED: $failures rows not accounted for"
  exit 1
fi
echo "MUTANTS PASSED"
}
main "$@"
exit $?
