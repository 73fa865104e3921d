#!/usr/bin/env python3
"""Coverage report of make coverage: cov_report.py [--one-config] <merged coverage.dat> <goals
file>.

Reads the coverage database that verilator_coverage merged from every test run of both
configurations (make coverage) or of one (make coverage-<config>, --one-config: the goals
of the cover points are set over both configurations, so there the bins below their goal
are printed and do not fail the report; line and branch coverage do). Excluded, with the reason: the bodies of functions that the RTL calls only
to compute parameters (every call in a localparam or parameter line, or in another such
function); they run during elaboration, never in the simulated hardware, so no test can
reach them. They are listed in the report.
Line coverage: a source line of the RTL is hit when a block point of Verilator's line
coverage that spans it was hit in any run and instance; branch coverage: every branch point
(if/else, case arm) of the RTL, hit in any run and instance. Points of files outside rtl/
are left out (the benches are not measured, see dv/coverage/coverage.vlt). Cover points:
every bin of the environment's covergroups with its goal (hits) from the goals file
("<covergroup>.<coverpoint>.<bin> <hits>", the last matching line wins, shell patterns
allowed). Prints the per-file table, every bin below its goal, and the figure lines; exits 1
on a shortfall, a missing or empty database or an unparsed line."""
import collections
import fnmatch
import pathlib
import re
import sys

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse(path):
    points = []
    with open(path, errors="replace") as f:
        for line in f:
            if line.startswith("#") or not line.strip():
                continue
            m = POINT.match(line.rstrip("\n"))
            if not m:
                raise ValueError(f"unparsed line in {path}: {line[:80]!r}")
            fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01") if kv)
            points.append((fields, int(m.group(2))))
    return points


def lines_of(spec):
    for part in spec.split(","):
        lo, _, hi = part.partition("-")
        yield from range(int(lo), int(hi or lo) + 1)


def read_goals(path):
    goals = []
    for line in open(path):
        line = line.split("#")[0].strip()
        if line:
            pattern, hits = line.split()
            goals.append((pattern, int(hits)))
    return goals


FUNC = re.compile(r"^\s*function\s+(?:automatic\s+)?(?:.*\s)?(\w+)\s*\(")


def elaboration_functions(root="rtl"):
    """(file, first line, last line) of every function called only to compute parameters."""
    texts = {}
    for path in sorted(pathlib.Path(root).rglob("*.sv")):
        texts[str(path)] = path.read_text(errors="replace").split("\n")
    funcs = {}
    for path, lines in texts.items():
        start = None
        for n, line in enumerate(lines, 1):
            m = FUNC.match(line)
            if m and start is None:
                start, name = n, m.group(1)
            elif start is not None and re.match(r"^\s*endfunction", line):
                funcs[name] = (path, start, n)
                start = None
    const = set(funcs)
    changed = True
    while changed:
        changed = False
        for name in sorted(const):
            for path, lines in texts.items():
                for n, line in enumerate(lines, 1):
                    if not re.search(rf"\b{name}\s*\(", line.split("//")[0]):
                        continue
                    fpath, first, last = funcs[name]
                    if path == fpath and n == first:
                        continue
                    inside = [f for f, (p, a, b) in funcs.items() if p == path and a <= n <= b]
                    if re.search(r"\b(localparam|parameter)\b", line):
                        continue
                    if inside and all(f in const for f in inside):
                        continue
                    const.discard(name)
                    changed = True
                    break
                if name not in const:
                    break
    return sorted(funcs[name] for name in const)


def main() -> int:
    args = sys.argv[1:]
    one_config = "--one-config" in args
    args = [a for a in args if a != "--one-config"]
    points = parse(args[0])
    goals = read_goals(args[1])
    excluded = elaboration_functions()
    print("coverage: excluded (functions that only compute parameters, run at elaboration):")
    for path, first, last in excluded:
        print(f"  {path}:{first}-{last}")

    def is_excluded(src, n):
        return any(src == p and a <= n <= b for p, a, b in excluded)

    line_hit = collections.defaultdict(bool)
    branch_hit = collections.defaultdict(bool)
    bins = collections.defaultdict(int)
    for fields, count in points:
        kind, src = fields.get("t"), fields.get("f", "")
        if kind == "covergroup":
            # Verilator names a class's covergroup type __vlAnonCG_<covergroup>.
            bins[fields["h"].replace("__vlAnonCG_", "")] += count
            continue
        if "rtl/" not in src:
            continue
        src = src[src.index("rtl/"):]
        if kind == "line":
            for n in lines_of(fields.get("S", fields["l"])):
                if not is_excluded(src, n):
                    line_hit[(src, n)] |= count > 0
        elif kind == "branch" and not is_excluded(src, int(fields["l"])):
            branch_hit[(src, fields["l"], fields["n"], fields["o"])] |= count > 0
    if not line_hit or not branch_hit:
        print("coverage: no line or branch points of the RTL in the database")
        return 1
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (src, _), hit in line_hit.items():
        per_file[src][0] += hit
        per_file[src][1] += 1
    for (src, *_), hit in branch_hit.items():
        per_file[src][2] += hit
        per_file[src][3] += 1
    print("coverage: per file (lines hit/total, branches hit/total), lowest first")
    for src, (lh, lt, bh, bt) in sorted(per_file.items(),
                                        key=lambda kv: kv[1][0] / max(kv[1][1], 1)):
        print(f"  {src:44} lines {lh:5}/{lt:<5} branches {bh:5}/{bt:<5}")
    line_pct = 100.0 * sum(line_hit.values()) / len(line_hit)
    branch_pct = 100.0 * sum(branch_hit.values()) / len(branch_hit)
    below = []
    for name, hits in sorted(bins.items()):
        goal = 1
        for pattern, g in goals:
            if fnmatch.fnmatchcase(name, pattern):
                goal = g
        if hits < goal:
            below.append((name, hits, goal))
    print(f"coverage: {len(bins)} cover-point bins, {len(below)} below their goal")
    for name, hits, goal in below:
        print(f"  unhit: {name} {hits} hits, goal {goal}")
    print(f"figure: coverage_line_percent {line_pct:.1f} percent target >= {TARGET:g}")
    print(f"figure: coverage_branch_percent {branch_pct:.1f} percent target >= {TARGET:g}")
    if one_config:
        print(f"coverage: {len(bins) - len(below)} of {len(bins)} bins at goal in this "
              "configuration (the goals apply to both configurations merged: make coverage)")
    else:
        print(f"figure: cover_bins_at_goal {len(bins) - len(below)} bins target >= {len(bins)}")
    if not bins:
        print("coverage: no cover-point bins in the database")
        return 1
    bins_ok = one_config or not below
    return 0 if (line_pct >= TARGET and branch_pct >= TARGET and bins_ok) else 1


if __name__ == "__main__":
    sys.exit(main())
