#!/usr/bin/env python3
"""Check the lines of the mutation table (dv/mutants/mutants.tsv) against the tree.

For every row: OK when its old text occurs exactly once on its line; MOVED when the line is
unchanged but has another number (its old text exactly once on the new line); GONE when the
line was changed or removed; AMBIGUOUS when, without a base commit, the old text is exactly
once on several lines of the file and not on the row's line; STALE when, with a base commit,
the row's line did not hold its old text at that commit either.
With --base COMMIT (the commit the line numbers refer to) a line is followed through
`git diff -U0 COMMIT -- file`: an unchanged line maps to its new number, a line inside a changed
hunk is GONE (the note says whether the old text is still on one of the new lines). Without a
base, a row whose line no longer holds its old text is MOVED to the one line of the file that
holds it exactly once, AMBIGUOUS with several, GONE with none.
--fix writes the new numbers of MOVED rows into the table (same text); GONE and AMBIGUOUS rows
are left for a redraw (dv/scripts/draw_mutants.sh, the test plan's "Mutation testing").
Exit status: 0 when every row is OK (or MOVED and fixed), 1 otherwise, 2 on a usage or table
error.
Usage: mutant_lines.py [--base COMMIT] [--fix] [--table FILE]
"""
import argparse
import re
import subprocess
import sys


def read_rows(path):
    lines = open(path).read().split("\n")
    rows = []
    for n, text in enumerate(lines):
        if not text or text.startswith("#"):
            continue
        f = text.split("\t")
        if len(f) < 9 or not f[2].isdigit():
            sys.exit(f"mutant_lines: {path}:{n + 1}: unparsed row")
        rows.append((n, f))
    return lines, rows


def hunks(base, path):
    """Hunks of git diff -U0 base -- path as (old_start, old_count, new_start, new_count)."""
    out = subprocess.run(["git", "diff", "-U0", base, "--", path], capture_output=True,
                         text=True)
    if out.returncode != 0:
        sys.exit(f"mutant_lines: git diff {base} -- {path} failed: {out.stderr.strip()}")
    res = []
    for m in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", out.stdout, re.M):
        res.append(tuple(int(g) if g is not None else 1 for g in m.groups()))
    return res


def base_holds(base, path, line, old):
    """The line of the file at the base commit holds the old text exactly once."""
    out = subprocess.run(["git", "show", f"{base}:{path}"], capture_output=True, text=True)
    if out.returncode != 0:
        return False
    src = out.stdout.split("\n")
    return 1 <= line <= len(src) and src[line - 1].count(old) == 1


def follow(base, path, line):
    """New number of old line `line`, or None when a hunk changed or removed it."""
    shift = 0
    for os_, oc, ns, nc in hunks(base, path):
        if oc == 0:
            # Pure insertion after old line os_.
            if os_ < line:
                shift += nc
            continue
        if os_ <= line < os_ + oc:
            return None
        if os_ + oc <= line:
            shift += nc - oc
    return line + shift


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--base")
    ap.add_argument("--fix", action="store_true")
    ap.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = ap.parse_args()
    lines, rows = read_rows(args.table)
    bad = 0
    fixed = 0
    for n, f in rows:
        mid, path, line, old = f[0], f[1], int(f[2]), f[4]
        try:
            src = open(path).read().split("\n")
        except OSError:
            print(f"{mid} GONE       {path}:{line} (file not found)")
            bad += 1
            continue
        holds = [i + 1 for i, t in enumerate(src) if t.count(old) == 1]
        on_line = 1 <= line <= len(src) and src[line - 1].count(old) == 1
        verdict, new = None, None
        near = ", ".join(str(h) for h in holds) or "none"
        if args.base:
            new = follow(args.base, path, line)
            if not base_holds(args.base, path, line, old):
                verdict = f"STALE      {path}:{line} (the base does not hold the old text " \
                          f"there; lines holding it once now: {near})"
            elif new is None:
                verdict = f"GONE       {path}:{line} (line changed; lines holding the old " \
                          f"text once: {near})"
            elif new == line and on_line:
                verdict = "OK"
            elif src[new - 1].count(old) == 1:
                verdict = f"MOVED      {path}:{line} -> {new}"
            else:
                verdict = f"GONE       {path}:{line} -> {new} (old text not once there; " \
                          f"lines holding it once: {near})"
        elif on_line:
            verdict = "OK"
        elif len(holds) == 1:
            new = holds[0]
            verdict = f"MOVED      {path}:{line} -> {new}"
        elif holds:
            verdict = f"AMBIGUOUS  {path}:{line} (old text once on lines " \
                      f"{', '.join(str(h) for h in holds)})"
        else:
            verdict = f"GONE       {path}:{line} (old text on no line)"
        if verdict == "OK":
            print(f"{mid} OK         {path}:{line}")
            continue
        print(f"{mid} {verdict}")
        if verdict.startswith("MOVED") and args.fix:
            f[2] = str(new)
            lines[n] = "\t".join(f)
            fixed += 1
        else:
            bad += 1
    if fixed:
        open(args.table, "w").write("\n".join(lines))
        print(f"mutant_lines: {fixed} line numbers updated in {args.table}")
    print(f"mutant_lines: {len(rows)} rows, {bad} to redraw or resolve")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
