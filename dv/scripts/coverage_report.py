#!/usr/bin/env python3
"""Coverage report of the RTL over the runs of the test suite.

Usage: coverage_report.py <merged coverage.dat> <exclusions file> <cover-point log> <goal %>

Reads a Verilator coverage database (merged by verilator_coverage from every run of the
suite), keeps the line and branch points of the product's sources (files under rtl/), drops
the points that the exclusions file names (one "<file>[:<first>[-<last>]] <reason>" a line;
a reason is required), and prints a table of lines and branches hit per unit (the folder
under rtl/). The cover-point log holds the "COVER <name> <count>" lines that the top-level
bench prints at the end of each run; the report sums them over the suite and lists every
test-plan cover point never hit, with the covergroup bins of the database never hit.
Exit status 0 only when lines and branches both reach the goal over the whole RTL and every
test-plan cover point was hit (the requirements' coverage goal); 1 otherwise; 2 when an
input is missing, empty or cannot be parsed. Covergroup bins never hit are listed and
counted in the closing line, but do not decide the status (the requirements name the test
plan's cover points, and some bins, such as reserved exception causes, cannot be hit).
"""
import collections
import re
import sys


def fail_input(msg):
    print(f"coverage: {msg}")
    sys.exit(2)


def parse_points(path):
    points = []
    try:
        text = open(path, encoding="utf-8", errors="replace").read()
    except OSError as err:
        fail_input(f"cannot read {path}: {err}")
    for line in text.splitlines():
        if not line.startswith("C '"):
            continue
        m = re.match(r"C '(.*)' (\d+)$", line)
        if not m:
            fail_input(f"unparsed line in {path}: {line[:80]}")
        fields = {}
        for item in m.group(1).split("\x01"):
            if "\x02" in item:
                key, val = item.split("\x02", 1)
                fields[key] = val
        fields["count"] = int(m.group(2))
        points.append(fields)
    if not points:
        fail_input(f"no coverage points in {path}")
    return points


def parse_exclusions(path):
    rules = []
    try:
        lines = open(path, encoding="utf-8").read().splitlines()
    except OSError as err:
        fail_input(f"cannot read {path}: {err}")
    for num, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            fail_input(f"{path}:{num}: an exclusion needs a reason")
        m = re.match(r"^([^:]+)(?::(\d+)(?:-(\d+))?)?$", parts[0])
        if not m:
            fail_input(f"{path}:{num}: cannot parse '{parts[0]}'")
        first = int(m.group(2)) if m.group(2) else None
        last = int(m.group(3)) if m.group(3) else first
        rules.append((m.group(1), first, last, parts[1]))
    return rules


def excluded(point, rules):
    for fname, first, last, _ in rules:
        if point["f"] != fname:
            continue
        if first is None:
            return True
        line = int(point.get("l", "0"))
        if first <= line <= last:
            return True
    return False


def main():
    if len(sys.argv) != 5:
        fail_input(__doc__.strip().splitlines()[2])
    dat, excl, cover_log, goal = sys.argv[1], sys.argv[2], sys.argv[3], float(sys.argv[4])
    points = parse_points(dat)
    rules = parse_exclusions(excl)

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])  # lines, lines hit, branches, hit
    dropped = 0
    for p in points:
        if p.get("t") not in ("line", "branch") or not p.get("f", "").startswith("rtl/"):
            continue
        if excluded(p, rules):
            dropped += 1
            continue
        unit = p["f"].split("/")[1]
        k = 0 if p["t"] == "line" else 2
        totals[unit][k] += 1
        totals[unit][k + 1] += 1 if p["count"] > 0 else 0
    if not totals:
        fail_input(f"no line or branch points of rtl/ in {dat}")

    def pct(hit, all_):
        return 100.0 * hit / all_ if all_ else 100.0

    print(f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    sums = [0, 0, 0, 0]
    for unit in sorted(totals):
        t = totals[unit]
        sums = [a + b for a, b in zip(sums, t)]
        print(f"{unit:<10} {t[1]:>6}/{t[0]:<6} {pct(t[1], t[0]):6.1f} "
              f"{t[3]:>6}/{t[2]:<6} {pct(t[3], t[2]):6.1f}")
    line_pct, br_pct = pct(sums[1], sums[0]), pct(sums[3], sums[2])
    print(f"{'all':<10} {sums[1]:>6}/{sums[0]:<6} {line_pct:6.1f} "
          f"{sums[3]:>6}/{sums[2]:<6} {br_pct:6.1f}")
    print(f"excluded points: {dropped} ({len(rules)} rules in {excl}, each with its reason)")

    # Test-plan cover points, summed over the runs.
    counts = collections.Counter()
    try:
        for line in open(cover_log, encoding="utf-8", errors="replace"):
            m = re.match(r"^COVER (\S+) (\d+)\s*$", line)
            if m:
                counts[m.group(1)] += int(m.group(2))
    except OSError as err:
        fail_input(f"cannot read {cover_log}: {err}")
    if not counts:
        fail_input(f"no COVER lines in {cover_log}")
    never = sorted(name for name, n in counts.items() if n == 0)
    print(f"test-plan cover points: {len(counts) - len(never)} of {len(counts)} hit")
    for name in never:
        print(f"  never hit: {name}")
    bins = [p for p in points if p.get("t") == "covergroup"]
    bins_never = sorted({p.get("h", "?") for p in bins if p["count"] == 0})
    print(f"covergroup bins: {len(bins) - len(bins_never)} of {len(bins)} hit")
    for name in bins_never:
        print(f"  never hit: {name}")

    ok = line_pct >= goal and br_pct >= goal and not never
    print(f"COVERAGE {'MET' if ok else 'MISSED'}: lines {line_pct:.1f} %, branches "
          f"{br_pct:.1f} % (goal {goal:.0f} %), cover points never hit: "
          f"{len(never)}, covergroup bins never hit: {len(bins_never)}")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
