#!/usr/bin/env python3
"""Complete the mutation table (dv/mutants/mutants.tsv): draw the rows still missing.

Every row drawn or run so far stays, survivors included. A row leaves the table only when its
line is gone (its old text on no line of its file, as dv/scripts/mutant_lines.py finds it without
a base) or when it does not build (--no-build ID, from a run's "build failed" verdict); it stays
as a comment line "# left: ..." so its id is never used again. Rows whose line moved get the new
number. Then each unit gets as many control and datapath rows as the first draw gave it (QUOTA);
a missing row is drawn from its unit and class and gets a new id after the highest one.
Lines: dv/scripts/draw_mutants.sh (every candidate of the unit, in the order of shuf with the
fixed random source), first line of the right class that is not a row yet, whose code text is on
no other line of its file and to which an operator applies. Class: control for a condition, a
case item or an assignment to a control signal (name matches CONTROL); datapath otherwise.
Operators (OPERATORS, fixed order): every site where one applies on the line is listed, and the
list is put in the order of shuf with the same fixed random source; the first site is taken.
Build: the one with the fewest source files among dv/builds/*.f that hold the file and have a
listed test (no 16-router or gate-level build); test: its first listed "random" test, else its
first listed test, never a known failure. New rows are "not run" until a run writes the status.
A row that has not run yet whose build or test is not the one this rule gives gets that build
and test (its line and fault stay); a row that has run keeps its build.
Usage: draw_mutants.py [--no-build ID]... [--write]   (without --write: print only)
"""
import argparse
import glob
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutant_lines  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
# (control, datapath) rows per unit, as the first draw shared the 30 rows (test plan).
QUOTA = {"router": (3, 3), "ni": (4, 4), "rob": (2, 2), "adapter": (3, 2), "qos": (1, 1),
         "regs": (1, 2), "common": (1, 1)}
CONTROL = re.compile(r"valid|vld|ready|rdy|last|gnt|grant|req|state|cnt|count|ptr|cred|full|"
                     r"empty|fav|age|pend|busy|push|pop|sel|lock|hold|stall|open|close|done|"
                     r"start|ack|_en\b|enable|issue|alloc|free|retire|commit|clear|head|tail|"
                     r"wait", re.I)
# Builds never drawn for: the 16-router ones (router_smoke is a 4 x 4 mesh of routers) and the
# gate-level one.
LARGE = {"top_server", "top_server_sync", "mesh_server", "router_smoke", "gate_top_edge"}
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.\[\]: +\-]*?)\s*(<=|=)(?!=)\s*(.*);\s*$")


def rand_source(n=200000):
    f = tempfile.NamedTemporaryFile(delete=False)
    f.write(b"17\n" * n)
    f.close()
    return f.name


def shuf(items, src):
    """items in the order of shuf --random-source=<(yes 17)."""
    if not items:
        return []
    out = subprocess.run(["shuf", "--random-source=" + src], input="".join(
        f"{i}\n" for i in range(len(items))), capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def subs(code, start, pat, repl):
    """One mutated code text per match of pat at or after start."""
    return [code[:m.start()] + repl(m) + code[m.end():]
            for m in re.finditer(pat, code) if m.start() >= start]


def sites(code, cls, words=None):
    """(operator, new code) for every site of every operator on the code text; words: the
    identifiers of the file (a sibling must be one of them)."""
    m = ASSIGN.match(code)
    cond = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(begin)?\s*$", code)
    start = m.start(4) if m else 0
    res = []
    res += [("eq-swap", c) for c in subs(code, start, r"(?<![=!<>])(==|!=)(?!=)",
                                         lambda x: "!=" if x.group(1) == "==" else "==")]
    rel = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}
    res += [("rel-swap", c) for c in subs(code, start, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                                          lambda x: rel[x.group(1)])]
    res += [("and-or", c) for c in subs(code, start, r"&&|\|\|",
                                        lambda x: "||" if x.group(0) == "&&" else "&&")]
    if cond:
        res.append(("negate", code[:cond.start(1)] + "!(" + cond.group(1) + ")" +
                    code[cond.end(1):]))
    elif m and cls == "control":
        res.append(("negate", code[:m.start(4)] + "!(" + m.group(4) + ")" + code[m.end(4):]))
    res += [("const", c) for c in subs(code, start, r"1'b[01]|'[01](?![\w'])",
                                       lambda x: {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1",
                                                  "'1": "'0"}[x.group(0)])]
    res += [("off-by-one", c) for c in subs(code, start, r"([+-])(\s*)(\d+'[bdh]\d+|\d+)\b",
                                            lambda x: ("-" if x.group(1) == "+" else "+") +
                                            x.group(2) + x.group(3))]
    res += [("off-by-one", c) for c in subs(code, start, r"\[(\d+)\]",
                                            lambda x: f"[{int(x.group(1)) - 1 or 1}]")]
    if m and m.group(3) == "<=" and m.group(4).strip() != m.group(2).strip():
        res.append(("hold", code[:m.start(4)] + m.group(2).strip() + code[m.end(4):]))
    # Only to a sibling that the file declares: a name_d or name_q without its other stage
    # would not build.
    for x in re.finditer(r"\b(\w+)_([dq])\b", code):
        sib = x.group(1) + ("_q" if x.group(2) == "d" else "_d")
        if x.start() >= start and (words is None or sib in words):
            res.append(("sibling", code[:x.start()] + sib + code[x.end():]))
    return [(op, c) for op, c in res if c != code]


def sources(flist, seen=None):
    out = []
    for line in open(flist):
        t = line.split("#")[0].split("//")[0].split()
        if len(t) >= 2 and t[0] == "-f":
            out += sources(t[1])
        elif len(t) == 1 and re.search(r"\.(sv|svh|v)$", t[0]):
            out.append(t[0])
    return out


def tests_of():
    known = set()
    for line in open("dv/tests/known_failures.list"):
        t = line.split("#")[0].split()
        if len(t) >= 2:
            known.add((t[0], t[1]))
    tests = {}
    for lst in sorted(glob.glob("dv/tests/lists/*.list")):
        if os.path.basename(lst).startswith("zz_"):
            continue
        for line in open(lst):
            t = line.split("#")[0].split()
            if len(t) >= 2 and (t[0], t[1]) not in known:
                tests.setdefault(t[0], []).append(" ".join(t[1:]))
    return tests


def build_for(path, tests, srcs):
    fits = [(len(s), b) for b, s in srcs.items() if path in s and b in tests]
    if not fits:
        return None, None
    b = min(fits)[1]
    rnd = [t for t in tests[b] if "rand" in t.split()[0]]
    return b, (rnd or tests[b])[0]


def unit_of(path):
    out = subprocess.run(["bash", "-c", "source <(sed -n '/^unit_of()/,/^}/p' "
                          "dv/scripts/draw_mutants.sh); unit_of " + path],
                         capture_output=True, text=True)
    return out.stdout.strip()


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--no-build", action="append", default=[])
    ap.add_argument("--write", action="store_true")
    args = ap.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "../.."))
    lines, rows = mutant_lines.read_rows(TABLE)
    ids = [int(i) for i in re.findall(r"^(?:# left: )?M(\d+)\b", "\n".join(lines), re.M)]
    next_id = max(ids) + 1
    have = {}
    out = list(lines)
    for n, f in rows:
        src = open(f[1]).read().split("\n") if os.path.exists(f[1]) else []
        holds = [i + 1 for i, t in enumerate(src) if t.count(f[4]) == 1]
        line = int(f[2])
        on_line = 1 <= line <= len(src) and src[line - 1].count(f[4]) == 1
        gone = not on_line and not holds
        if gone or f[0] in args.no_build:
            why = "its line is gone" if gone else "it does not build"
            out[n] = f"# left: {f[0]} {f[1]}:{f[2]} ({why}; class {f[3]}, unit {unit_of(f[1])})"
            print(f"{f[0]} leaves the table: {why}")
            continue
        if not on_line and len(holds) == 1:
            f[2] = str(holds[0])
            out[n] = "\t".join(f)
            print(f"{f[0]} moved to {f[1]}:{f[2]}")
        key = (unit_of(f[1]), f[3])
        have.setdefault(key, []).append((f[1], int(f[2])))
    srcs = {os.path.basename(b)[:-2]: set(sources(b)) for b in glob.glob("dv/builds/*.f")
            if os.path.basename(b)[:-2] not in LARGE}
    tests = tests_of()
    for n, f in rows:
        if out[n].startswith("#") or f[8] != "not run":
            continue
        b, t = build_for(f[1], tests, srcs)
        if b and (b, t) != (f[6], f[7]):
            print(f"{f[0]} (not run) moves from {f[6]} {f[7]} to the smallest build: {b} {t}")
            f[6], f[7] = b, t
            out[n] = "\t".join(f)
    src = rand_source()
    draw = subprocess.run(["bash", "dv/scripts/draw_mutants.sh", "100000"], capture_output=True,
                          text=True, check=True).stdout.split("\n")
    taken = {x for v in have.values() for x in v}
    new_rows = []
    for unit, (nc, nd) in QUOTA.items():
        for cls, quota in (("control", nc), ("datapath", nd)):
            missing = quota - len(have.get((unit, cls), []))
            for cand in draw:
                if missing <= 0:
                    break
                m = re.match(r"(\S+) (\d+) (\S+):(\d+) ", cand)
                if not m or m.group(1) != unit:
                    continue
                path, line = m.group(3), int(m.group(4))
                if (path, line) in taken:
                    continue
                text = open(path).read().split("\n")
                code = re.sub(r"\s*//.*$", "", text[line - 1]).rstrip()
                old = code.strip()
                is_ctl = bool(re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", code)) or \
                    bool(re.match(r"\s*[\w']+\s*:\s*\S", code))
                am = ASSIGN.match(code)
                is_ctl = is_ctl or bool(am and CONTROL.search(am.group(2)))
                if ("control" if is_ctl else "datapath") != cls:
                    continue
                if sum(t.count(old) for t in text) != 1:
                    continue
                words = set(re.findall(r"\b\w+\b", "\n".join(text)))
                choice = shuf(sites(code, cls, words), src)
                b, t = build_for(path, tests, srcs)
                if not choice or not b:
                    continue
                op, new = choice[0]
                mid = f"M{next_id:02d}"
                next_id += 1
                row = [mid, path, str(line), cls, old, new.strip(), b, t, "not run",
                       f"drawn: {unit} rank {m.group(2)}, operator {op}"]
                new_rows.append("\t".join(row))
                taken.add((path, line))
                missing -= 1
                print(f"{mid} drawn: {path}:{line} {cls} {op}: {old}  ->  {new.strip()}"
                      f"  [{b} {t}]")
            if missing > 0:
                print(f"draw_mutants: no candidate left for {unit} {cls}")
                return 1
    os.unlink(src)
    while out and out[-1] == "":
        out.pop()
    out += new_rows
    if args.write:
        open(TABLE, "w").write("\n".join(out) + "\n")
        print(f"draw_mutants: {TABLE} written ({len(new_rows)} rows added)")
    else:
        print(f"draw_mutants: {len(new_rows)} rows to add (--write writes them)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
