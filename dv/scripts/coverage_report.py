#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the data files of the last make coverage run.

Reads the list of data files that dv/scripts/run_tests.sh wrote (one line per test:
<build> <test> <data file>), merges them with verilator_coverage --write, writes the lcov file
(--write-info) and the annotated sources (--annotate), and prints a table per RTL file and per
unit folder. Lines are the lcov DA records that verilator_coverage writes for rtl/ files (each
source line that a line or branch point spans; hit when its count is above zero). Branches are
the decision arms among the data file's points in rtl/ files: type "branch" (the then and else
arm of an if, the else counted also when not written, the two sides of a ?:) and the type
"line" points of an else-if chain's first arm ("elsif") and of each case item ("case"); one per
source position and arm, counted over every instance of every build. Cover points: the
covergroup bins of the test plan (type "covergroup", named <covergroup>.<coverpoint or
cross>.<bin>) and the checkers' cover properties (type "user", named <file>:<property>), each
merged over every build and instance; a point with a zero count must be listed in the file of
missed points with its reason. Fails when a data file is missing, a tool fails, a line of its
output cannot be parsed, a unit folder has no data, an exclusion has no reason or no longer
matches its source line, a unit folder or the total of lines or branches is below the minimum,
or a cover point is missed and not listed with a reason.
Usage: coverage_report.py LIST OUT_DIR EXCLUSIONS MISSED_POINTS
"""

import collections
import os
import re
import subprocess
import sys

# Unit folders every full run must report; a missing one means its tests did not run.
UNITS = ["rtl/adapter", "rtl/common", "rtl/ni", "rtl/qos", "rtl/regs", "rtl/router", "rtl/top"]
BRANCH_TYPE = "branch"
BRANCH_LINE_ARMS = ("elsif", "case")
LINE_TYPES = ("line", "branch")
COVERGROUP_TYPE = "covergroup"
COVER_PROPERTY_TYPE = "user"
ANON_CG_PREFIX = "__vlAnonCG_"
MINIMUM = 90.0  # required line and branch coverage, percent


def fail(msg):
    print(f"coverage: FAILED: {msg}")
    sys.exit(1)


def run(cmd):
    proc = subprocess.run(cmd, capture_output=True, text=True, check=False)
    if proc.returncode != 0:
        fail(f"{' '.join(cmd[:2])} exited {proc.returncode}: {proc.stderr.strip()[:400]}")
    return proc.stdout


def read_list(path):
    """The data file of every test of the last run; every one must exist."""
    if not os.path.isfile(path):
        fail(f"no list of data files ({path}): run make test first")
    files, missing, seen = [], [], set()
    with open(path, encoding="utf-8") as fh:
        for num, line in enumerate(fh, 1):
            fields = line.split()
            if len(fields) != 3:
                fail(f"{path}:{num}: unparsed line: {line.rstrip()}")
            build, test, dat = fields
            if dat in seen:
                fail(f"{path}:{num}: data file {dat} named by two tests")
            seen.add(dat)
            if not os.path.isfile(dat) or os.path.getsize(dat) == 0:
                missing.append(f"{build} {test} ({dat})")
            files.append(dat)
    if not files:
        fail(f"{path} names no test")
    if missing:
        fail(f"{len(missing)} data files missing: " + "; ".join(missing[:20]))
    return files


def read_exclusions(path):
    """coverage_off entries, each under a reason line and an 'expect:' line naming its text."""
    if not os.path.isfile(path):
        fail(f"exclusion file {path} missing")
    entries, comments = [], []
    off_re = re.compile(r'^coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:\s*-\s*(\d+))?$')
    with open(path, encoding="utf-8") as fh:
        for num, raw in enumerate(fh, 1):
            line = raw.strip()
            if line.startswith("//"):
                comments.append(line[2:].strip())
                continue
            if not line or line == "`verilator_config":
                comments = []
                continue
            match = off_re.match(line)
            if not match:
                fail(f"{path}:{num}: not a coverage_off -file -lines entry: {line}")
            expect = [c[len("expect:"):].strip() for c in comments if c.startswith("expect:")]
            reason = [c for c in comments if not c.startswith("expect:")]
            if not reason or len(expect) != 1 or not expect[0]:
                fail(f"{path}:{num}: exclusion without a reason and one 'expect:' line")
            src, first = match.group(1), int(match.group(2))
            last = int(match.group(3) or first)
            if not os.path.isfile(src):
                fail(f"{path}:{num}: excluded file {src} missing")
            with open(src, encoding="utf-8") as sfh:
                text = sfh.read().splitlines()
            if last > len(text) or expect[0] not in text[first - 1]:
                fail(f"{path}:{num}: {src}:{first} no longer reads '{expect[0]}'")
            entries.append((src, first, last, " ".join(reason)))
            comments = []
    return entries


def read_missed(path):
    """Listed missed cover points: name -> reason; one '<name> # <reason>' per line."""
    if not os.path.isfile(path):
        fail(f"file of missed cover points {path} missing")
    listed = {}
    with open(path, encoding="utf-8") as fh:
        for num, raw in enumerate(fh, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, sep, reason = line.partition(" # ")
            if not sep or not reason.strip() or len(name.split()) != 1:
                fail(f"{path}:{num}: not '<cover point> # <reason>': {line}")
            if name in listed:
                fail(f"{path}:{num}: {name} listed twice")
            listed[name] = reason.strip()
    return listed


def cover_name(keys):
    """The cover point's name, the same in every build and instance."""
    if keys["t"] == COVERGROUP_TYPE:
        name = keys.get("h", "")
        if name.startswith(ANON_CG_PREFIX):
            name = name[len(ANON_CG_PREFIX):]
        return name
    return f"{os.path.basename(keys['f'])}:{keys.get('o', '')}"


def parse_dat(path):
    """Points of the merged data file: (file, line, column, arm) -> (type, count); cover points:
    (type, name) -> count."""
    points = collections.defaultdict(lambda: [None, 0])
    covers = collections.Counter()
    other = collections.Counter()
    rec_re = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="surrogateescape") as fh:
        for num, line in enumerate(fh, 1):
            line = line.rstrip("\n")
            if line.startswith("#"):
                continue
            match = rec_re.match(line)
            if not match:
                fail(f"{path}:{num}: unparsed line: {line[:120]!r}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                name, sep, value = field.partition("\x02")
                if not sep:
                    fail(f"{path}:{num}: unparsed field {field[:60]!r}")
                keys[name] = value
            if not {"f", "l", "t"} <= keys.keys():
                fail(f"{path}:{num}: point without file, line or type")
            if keys["t"] in (COVERGROUP_TYPE, COVER_PROPERTY_TYPE):
                # Cover points: reported apart, not part of the line and branch figures.
                name = cover_name(keys)
                if not name or name.endswith(":"):
                    fail(f"{path}:{num}: cover point without a name")
                covers[(keys["t"], name)] += int(match.group(2))
                continue
            if not keys["f"].startswith("rtl/"):
                other["outside rtl/"] += 1
                continue
            if keys["t"] not in LINE_TYPES:
                other[keys["t"]] += 1
                continue
            if "o" not in keys:
                fail(f"{path}:{num}: line or branch point without comment")
            key = (keys["f"], int(keys["l"]), int(keys.get("n", 0)), keys["o"])
            is_branch = keys["t"] == BRANCH_TYPE or keys["o"] in BRANCH_LINE_ARMS
            points[key][0] = BRANCH_TYPE if is_branch else keys["t"]
            points[key][1] += int(match.group(2))
    return points, covers, other


def report_covers(covers, listed, path):
    """Print the cover points per type and every missed one; the names of the missed points
    without a listed reason."""
    unlisted = []
    titles = {COVERGROUP_TYPE: "covergroup bins (test plan)",
              COVER_PROPERTY_TYPE: "checker cover properties"}
    for ptype, title in titles.items():
        names = sorted(n for t, n in covers if t == ptype)
        missed = [n for n in names if covers[(ptype, n)] == 0]
        print(f"coverage: {title}, merged over all builds: {len(names) - len(missed)} of "
              f"{len(names)} hit")
        for name in missed:
            if name in listed:
                print(f"  missed {name}: {listed[name]}")
            else:
                print(f"  missed {name}: NO REASON LISTED in {path}")
                unlisted.append(name)
    hit_listed = sorted(n for t, n in covers if covers[(t, n)] > 0 and n in listed)
    if hit_listed:
        print(f"coverage: listed in {path} but hit in this run: " + " ".join(hit_listed))
    return unlisted


def parse_info(path):
    """Per-file lines of the lcov file: file -> {line: count}."""
    lines = collections.defaultdict(dict)
    current = None
    with open(path, encoding="utf-8", errors="surrogateescape") as fh:
        for num, line in enumerate(fh, 1):
            line = line.rstrip("\n")
            tag, _, value = line.partition(":")
            if tag == "SF":
                current = value
            elif tag == "DA" and current is not None:
                lnum, count = value.split(",")[:2]
                lines[current][int(lnum)] = max(lines[current].get(int(lnum), 0), int(count))
            elif line == "end_of_record":
                current = None
            elif tag in ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
                continue
            else:
                fail(f"{path}:{num}: unparsed line: {line[:120]!r}")
    return {f: v for f, v in lines.items() if f.startswith("rtl/")}


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def main(argv):
    if len(argv) != 5:
        fail("usage: coverage_report.py LIST OUT_DIR EXCLUSIONS MISSED_POINTS")
    list_path, out_dir, excl_path, missed_path = argv[1:5]
    minimum = MINIMUM
    dats = read_list(list_path)
    exclusions = read_exclusions(excl_path)
    listed = read_missed(missed_path)
    os.makedirs(out_dir, exist_ok=True)
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "merged.info")
    annotated = os.path.join(out_dir, "annotated")
    run(["verilator_coverage", "--write", merged] + dats)
    run(["verilator_coverage", "--write-info", info, merged])
    run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged])
    points, covers, other = parse_dat(merged)
    lines = parse_info(info)
    # The exclusions apply at build time; applied here too, a build made before an entry was
    # added reports the same figures as one made after.
    def excluded(src, lnum):
        return any(src == e[0] and e[1] <= lnum <= e[2] for e in exclusions)
    points = {k: v for k, v in points.items() if not excluded(k[0], k[1])}
    lines = {f: {n: c for n, c in per.items() if not excluded(f, n)} for f, per in lines.items()}
    lines = {f: per for f, per in lines.items() if per}
    if not points or not lines:
        fail("no RTL coverage points in the data files (built without the coverage flags?)")
    point_files = {key[0] for key in points}
    if point_files != set(lines):
        fail("data file and lcov file disagree on the RTL files: "
             + " ".join(sorted(point_files ^ set(lines))))
    # Per file: [lines hit, lines, branches hit, branches]
    stats = collections.defaultdict(lambda: [0, 0, 0, 0])
    for src, per_line in lines.items():
        stats[src][0] += sum(1 for c in per_line.values() if c > 0)
        stats[src][1] += len(per_line)
    missed_branches = collections.defaultdict(list)
    for (src, lnum, _, arm), (ptype, count) in sorted(points.items()):
        if ptype != BRANCH_TYPE:
            continue
        stats[src][3] += 1
        if count > 0:
            stats[src][2] += 1
        else:
            missed_branches[src].append(f"{lnum}:{arm}")
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for src, row in stats.items():
        unit = os.path.dirname(src)
        for i in range(4):
            units[unit][i] += row[i]
    absent = [u for u in UNITS if u not in units]
    fmt = "{:<44} {:>6} {:>6} {:>7} {:>6} {:>6} {:>7}"
    print(f"coverage: {len(dats)} data files merged into {merged}; lcov {info}; "
          f"annotated sources {annotated}/")
    print(fmt.format("file", "lines", "hit", "line%", "branch", "hit", "branch%"))
    for src in sorted(stats):
        lh, lt, bh, bt = stats[src]
        print(fmt.format(src, lt, lh, f"{pct(lh, lt):.1f}", bt, bh, f"{pct(bh, bt):.1f}"))
    print()
    print(fmt.format("unit folder", "lines", "hit", "line%", "branch", "hit", "branch%"))
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        print(fmt.format(unit, lt, lh, f"{pct(lh, lt):.1f}", bt, bh, f"{pct(bh, bt):.1f}"))
    lh, lt, bh, bt = total
    print(fmt.format("total", lt, lh, f"{pct(lh, lt):.1f}", bt, bh, f"{pct(bh, bt):.1f}"))
    print()
    print(f"coverage: {len(exclusions)} excluded regions (reasons in {excl_path})")
    for src, first, last, reason in exclusions:
        print(f"  {src}:{first}-{last}: {reason}")
    unlisted = report_covers(covers, listed, missed_path)
    if any(other.values()):
        print("coverage: points not counted: "
              + ", ".join(f"{n} {t}" for t, n in sorted(other.items()) if n))
    with open(os.path.join(out_dir, "missed_branches.txt"), "w", encoding="utf-8") as fh:
        for src in sorted(missed_branches):
            fh.write(f"{src}: {' '.join(missed_branches[src])}\n")
    print(f"MEASURE coverage total lines {pct(lh, lt):.1f} % ({lh} of {lt}), "
          f"branches {pct(bh, bt):.1f} % ({bh} of {bt})")
    if absent:
        fail("no coverage data for unit folders " + " ".join(absent))
    low = [f"{unit} (lines {pct(row[0], row[1]):.1f} %, branches {pct(row[2], row[3]):.1f} %)"
           for unit, row in sorted(units.items())
           if pct(row[0], row[1]) < minimum or pct(row[2], row[3]) < minimum]
    if pct(lh, lt) < minimum or pct(bh, bt) < minimum:
        low.append(f"total (lines {pct(lh, lt):.1f} %, branches {pct(bh, bt):.1f} %)")
    if low:
        fail(f"below {minimum:.0f} %: " + "; ".join(low))
    if unlisted:
        fail(f"{len(unlisted)} cover points missed without a reason in {missed_path}")
    print("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
