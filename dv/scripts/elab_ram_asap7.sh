#!/usr/bin/env bash
# Elaborate the ASAP7 RAM wrappers with Yosys (read_slang) at the sizes the design uses, with the
# platform's register-file macros read from their liberty files as black boxes. Prints the
# macros (or flop array) of each size and fails if a size does not elaborate cleanly (hierarchy,
# check -assert, no latch). Needs FLOW_HOME (OpenROAD flow scripts with the asap7 platform).
# Usage: elab_ram_asap7.sh
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
export TMPDIR=/tmp
command -v yosys > /dev/null || { echo "FAIL  yosys not found on PATH"; exit 2; }
lib="${FLOW_HOME:-}/platforms/asap7/lib/NLDM"
[ -f "$lib/fakeregfile_128x64.lib" ] || { echo "FAIL  asap7 macro liberty not found (FLOW_HOME)"; exit 2; }
libs="$lib/fakeregfile_32x46.lib $lib/fakeregfile_64x64.lib $lib/fakeregfile_128x64.lib"
mkdir -p build/elab_ram_asap7
fail=0
# <WIDTH> <DEPTH>: server-mesh reorder buffer, edge-pair with sideband, edge-pair, two tilings of
# the smaller macros, and two flop arrays.
for size in "128 1024" "66 128" "64 128" "128 64" "20 300" "16 64" "64 64"; do
  read -r w d <<< "$size"
  for top in bsn_ram_1r1w bsn_ram_1p; do
    log="build/elab_ram_asap7/${top}_${d}x${w}.log"
    if yosys -l "$log" -p "read_liberty -lib $libs; \
        read_slang -f rtl/bsn_common_asap7.f --top $top -G WIDTH=$w -G DEPTH=$d; \
        hierarchy -check -top $top; proc; flatten; memory -nomap; opt_clean; check -assert; \
        select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; stat" > /dev/null 2>&1; then
      map=$(grep -E '^ +[0-9]+ +(fakeregfile_[0-9x]+|\$mem_v2)$' "$log" | tail -n 1 | xargs)
      echo "PASS  $top ${d}x${w}: ${map/\$mem_v2/flop array}"
    else
      fail=1
      echo "FAIL  $top ${d}x${w} (log: $log)"
    fi
  done
done
[ $fail -eq 0 ]
