#!/usr/bin/env bash
# List the candidate RTL lines for mutation and draw them, per unit, in a repeatable random order.
# Candidates: logic lines of the hand-written RTL (assignments, conditions, case items); not
# comments, declarations, ports, port or parameter connections, loop headers, blank lines,
# elaboration checks, generate conditions on parameters, or the sinks that mark a signal as
# deliberately unused for lint. Interfaces, packages, tops and the technology wrappers are left
# out, as is the generated register package. Units: router, ni (initiator and target NI), rob
# (reorder buffer), adapter, qos, regs, common.
# Output: one line per candidate, "<unit> <rank> <file>:<line> <text>", each unit's candidates in
# the order drawn by shuf from a fixed random source, so the same tree gives the same draw.
# The first lines (starting with #) give each unit's candidate count and its share of TOTAL
# mutants, in proportion to the candidates (largest remainder).
# Usage: draw_mutants.sh [N [TOTAL]]   (N: candidates printed per unit, default 12; TOTAL: 30)
# dv/scripts/draw_mutants.py takes its lines from this order and picks their faults.
set -eu
cd "$(dirname "$0")/../.."
n=${1:-12}
total=${2:-30}
unit_of() {
  case $1 in
    rtl/router/*) echo router ;;
    rtl/ni/bsn_rob*) echo rob ;;
    rtl/ni/*) echo ni ;;
    rtl/adapter/*) echo adapter ;;
    rtl/qos/*) echo qos ;;
    rtl/regs/bsn_regs_pkg.sv) echo - ;;
    rtl/regs/*) echo regs ;;
    rtl/common/*) echo common ;;
    *) echo - ;;
  esac
}
# Every candidate line of one file as "<file>:<line> <text>".
candidates() {
  awk -v f="$1" '
    { s = $0; sub(/\/\/.*/, "", s); line[FNR] = s; raw[FNR] = $0 }
    END {
      kw = "^(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|import|" \
           "module|endmodule|genvar|for|end|endcase|endfunction|function|always_ff|always_comb|" \
           "always|begin|case|unique|priority|initial|return)([^A-Za-z0-9_]|$)"
      for (i = 1; i <= FNR; i++) {
        s = line[i]
        sub(/^[[:space:]]+/, "", s)
        # "end else if (...)" and "else if (...)" are conditions
        sub(/^end[[:space:]]+/, "", s)
        sub(/^else[[:space:]]+/, "", s)
        if (s ~ /^[[:space:]]*$/) continue
        if (s ~ /\$(error|fatal|warning|info)|g_bad/) continue
        if (s ~ kw) continue
        if (s ~ /^\./) continue
        if (s ~ /^assign[[:space:]]+unused/) continue
        if (s ~ /'"'"'\{[[:space:]]*$/) continue
        # an enumeration member
        if (s ~ /^[A-Z][A-Za-z0-9_]*[[:space:]]*=[^=]*,?[[:space:]]*$/ && s !~ /;/) continue
        # a condition on parameters that opens a generate block, or an elaboration check
        if (s ~ /^if[[:space:]]*\(/) {
          stmt = ""
          for (j = i; j <= FNR && j < i + 4; j++) {
            stmt = stmt " " line[j]
            if (line[j] ~ /(begin|;)/) break
          }
          if (stmt ~ /begin[[:space:]]*:[[:space:]]*g_/) continue
          if (j < FNR && line[j + 1] ~ /\$(error|fatal)/) continue
        }
        # an assignment, a condition or a case item
        asg = (s ~ /(<=|[^=!<>]=[^=])/)
        cnd = (s ~ /^if[[:space:]]*\(/)
        itm = (s ~ /^[A-Za-z0-9_'"'"']+[[:space:]]*:[[:space:]]*[^[:space:]]/)
        if (asg || cnd || itm) {
          t = raw[i]; sub(/^[[:space:]]+/, "", t); print f ":" i " " t
        }
      }
    }' "$1"
}
units="router ni rob adapter qos regs common"
all=$(mktemp)
trap 'rm -f "$all"' EXIT
for u in $units; do
  for f in $(git ls-files 'rtl/*.sv'); do
    [ "$(unit_of "$f")" = "$u" ] && candidates "$f" | sed "s/^/$u /"
  done
done > "$all"
# Mutants per unit: TOTAL split in proportion to the candidate lines, by largest remainder.
echo "# unit candidates mutants (of $total)"
for u in $units; do echo "$u $(awk -v u="$u" '$1 == u' "$all" | wc -l)"; done \
  | awk -v t="$total" '{u[NR] = $1; c[NR] = $2; s += $2}
    END {for (i = 1; i <= NR; i++) {q[i] = int(t * c[i] / s); r[i] = t * c[i] / s - q[i]; n += q[i]}
         for (; n < t; n++) {b = 0; for (i = 1; i <= NR; i++) if (!b || r[i] > r[b]) b = i
                              q[b]++; r[b] = -1}
         for (i = 1; i <= NR; i++) print "# " u[i], c[i], q[i]}'
for u in $units; do
  awk -v u="$u" '$1 == u {sub(/^[^ ]+ /, ""); print}' "$all" \
    | shuf --random-source=<(yes 17) | head -n "$n" | awk -v u="$u" '{print u, NR, $0}'
done
