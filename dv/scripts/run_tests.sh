#!/usr/bin/env bash
# Build every simulation build named in the selected test lists, run every listed test, and print
# one line per test and a closing count. A test listed in dv/tests/known_failures.list runs and is
# reported, but does not fail the run. A build that fails fails every test of that build.
# Usage: run_tests.sh [LIST...]   (list names under dv/tests/lists/, default: all)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-900}
lists=()
if [ $# -eq 0 ]; then
  for f in dv/tests/lists/*.list; do lists+=("$f"); done
else
  for n in "$@"; do lists+=("dv/tests/lists/$n.list"); done
fi
for f in "${lists[@]}"; do
  [ -f "$f" ] || { echo "missing test list: $f"; exit 2; }
done
tests=$(cat "${lists[@]}" | sed -e 's/#.*//' -e '/^[[:space:]]*$/d')
[ -n "$tests" ] || { echo "no tests selected"; exit 2; }
builds=$(echo "$tests" | awk '{print $1}' | sort -u)
mkdir -p build/logs
declare -A build_ok
for b in $builds; do
  if make -s build B="$b" > "build/logs/build_$b.log" 2>&1; then
    build_ok[$b]=1
  else
    build_ok[$b]=0
    echo "BUILD FAILED: $b (see build/logs/build_$b.log)"
    tail -n 20 "build/logs/build_$b.log"
  fi
done
known=$(sed -e 's/#.*//' dv/tests/known_failures.list 2>/dev/null | awk 'NF>=2 {print $1" "$2}')
pass=0; fail=0; kfail=0; kpass=0
while read -r b t args; do
  log="build/logs/${b}__${t}.log"
  key="$b $t"
  ok=0
  if [ "${build_ok[$b]}" = 1 ]; then
    # shellcheck disable=SC2086
    timeout "$timeout_s" "build/$b/sim" +test="$t" +verilator+seed+1 +verilator+rand+reset+2 \
      $args > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && [ "$(grep -c '^TEST PASSED' "$log")" -eq 1 ] \
       && ! grep -q -e '^TEST FAILED' -e '%Error' -e '%Fatal' -e 'Assertion failed' "$log"; then
      ok=1
    fi
  fi
  isknown=0
  if echo "$known" | grep -qxF "$key"; then isknown=1; fi
  if [ $ok -eq 1 ]; then
    pass=$((pass + 1))
    if [ $isknown -eq 1 ]; then kpass=$((kpass + 1)); echo "PASS  $key (listed as known failure)";
    else echo "PASS  $key"; fi
  elif [ $isknown -eq 1 ]; then
    kfail=$((kfail + 1)); echo "KNOWN $key (known failure, see dv/tests/known_failures.list)"
  else
    fail=$((fail + 1)); echo "FAIL  $key (log: $log)"
    grep -m 5 -e 'TEST FAILED' -e '%Error' -e '%Fatal' -e 'ERROR' -e 'Assertion' "$log" | head -n 5
  fi
  grep -h '^MEASURE' "$log" 2>/dev/null | sed 's/^/      /'
done <<< "$tests"
echo "known failures run: $kfail failed, $kpass passed"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
