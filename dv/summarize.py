#!/usr/bin/env python3
"""Summarize test results: dv/summarize.py <results dir> <known failures> [<test> ...].

Reads the result files of the results folder (lines "<test> PASS" or "<test> FAIL", one
file per test run) and the logs beside them (<test>.log), prints one line per test and per
declared figure, and the closing lines. With test names, exactly those tests are judged: a
named test without a result fails (its build failed or it did not run); without, every
result found. The run fails on:
- a test that fails, unless the known-failures file lists it; a listed test fails the run
  when its log has no error line, or an error line its signature (a regular expression)
  does not match, or when it passes (a stale entry: take it off the list);
- a figure the table dv/figures.txt declares for a judged test that its log does not
  print, or that misses its target, unless the known-failures file lists the figure with
  its best value; a listed figure fails the run when it meets its target (stale) or is
  worse than its listed best;
- an unparsed line of any of these files, or no result at all.
Known-failure lines: "<test> | <signature> | <reason>" and
"<test> <figure> | best <value> | <reason>". Error lines: lines with ERROR, %Error, %Fatal
or "Assertion failed", except EXPECTED ERROR lines and the test's closing verdict."""
import pathlib
import re
import sys

FIGURES = pathlib.Path(__file__).with_name("figures.txt")
ERROR_LINE = re.compile(r"(?<!EXPECTED )ERROR|%Error|%Fatal|Assertion failed")
VERDICT_LINE = re.compile(r"TEST FAILED|: Verilog \$stop$")
BETTER = {">=": lambda a, b: a >= b, "<=": lambda a, b: a <= b}
problems = []


def read_known(path: pathlib.Path):
    tests, figures = {}, {}
    lines = path.read_text().splitlines() if path.exists() else []
    for n, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(" | ")
        head = parts[0].split()
        try:
            if len(parts) < 3 or len(head) not in (1, 2):
                raise ValueError("not '<test> [<figure>] | ... | <reason>'")
            if len(head) == 1:
                tests[head[0]] = (re.compile(" | ".join(parts[1:-1])), parts[-1])
            else:
                word, value = parts[1].split()
                if word != "best" or len(parts) != 3:
                    raise ValueError("not '<test> <figure> | best <value> | <reason>'")
                figures[tuple(head)] = (float(value), parts[2])
        except (ValueError, re.error) as err:
            problems.append(f"{path.name} line {n}: {err}")
    return tests, figures


def read_table():
    rows = []
    for n, line in enumerate(FIGURES.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) != 5 or words[2] not in ("print", ">=", "<="):
            problems.append(f"{FIGURES.name} line {n}: not 'test figure op target make-target'")
            continue
        target = None if words[2] == "print" else float(words[3])
        rows.append((words[4], words[1], words[2], target))
    return rows


def log_lines(results_dir: pathlib.Path, name: str):
    log = results_dir / f"{name}.log"
    return log.read_text(errors="replace").splitlines() if log.exists() else None


def main() -> int:
    results_dir, known_file = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2])
    known_tests, known_figs = read_known(known_file)
    table = read_table()
    verdicts = {}
    for path in sorted(results_dir.glob("*.result")):
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) != 2 or words[1] not in ("PASS", "FAIL"):
                problems.append(f"unparsed result line in {path.name}: {line!r}")
                continue
            verdicts[words[0]] = words[1]
    names = sys.argv[3:] or sorted(verdicts)
    passed, failed, known_failed = 0, 0, 0
    for name in names:
        verdict, entry = verdicts.get(name), known_tests.get(name)
        if verdict == "PASS" and entry:
            failed += 1
            print(f"FAIL {name} (passes, but listed in {known_file}: take it off the list)")
        elif verdict == "PASS":
            passed += 1
            print(f"PASS {name}")
        elif verdict == "FAIL" and entry:
            lines = log_lines(results_dir, name)
            errors = [l for l in lines or [] if ERROR_LINE.search(l) and not VERDICT_LINE.search(l)]
            other = [l for l in errors if not entry[0].search(l)]
            if errors and not other:
                known_failed += 1
                print(f"FAIL {name} (known issue, {len(errors)} error lines match its signature)")
                continue
            failed += 1
            why = "no log" if lines is None else "no error line" if not errors else \
                f"{len(other)} error lines outside its signature"
            print(f"FAIL {name} (listed as a known issue, but {why})")
            for line in other[:5]:
                print(f"    {line}")
        else:
            failed += 1
            print(f"FAIL {name}" + ("" if verdict else " (no result: not built or not run)"))
    wanted = set(names)
    for name in names:
        for line in log_lines(results_dir, name) or []:
            if line.startswith("figure:") or line.startswith("galois:"):
                print(f"{name}: {line}")
    fig_ok, fig_known, fig_bad = 0, 0, 0
    declared = set()
    for run, fig, op, target in table:
        if run not in wanted:
            continue
        declared.add((run, fig))
        values = [l.split()[2] for l in log_lines(results_dir, run) or []
                  if l.startswith(f"figure: {fig} ")]
        entry = known_figs.get((run, fig))
        if not values:
            fig_bad += 1
            print(f"FIGURE FAIL {run} {fig}: not printed")
            continue
        value = float(values[-1])
        if op == "print":
            fig_ok += 1
            print(f"figure {run} {fig} {value:g} (no target)")
        elif BETTER[op](value, target) and entry:
            fig_bad += 1
            print(f"FIGURE FAIL {run} {fig} {value:g} meets {op} {target:g}, but is listed in "
                  f"{known_file}: take it off the list")
        elif BETTER[op](value, target):
            fig_ok += 1
            print(f"figure {run} {fig} {value:g} target {op} {target:g}: met")
        elif entry and not BETTER[op](value, entry[0]):
            fig_bad += 1
            print(f"FIGURE FAIL {run} {fig} {value:g} target {op} {target:g}: worse than its "
                  f"listed best {entry[0]:g}")
        elif entry:
            fig_known += 1
            note = "" if value == entry[0] else f" (better than the listed best {entry[0]:g})"
            print(f"figure {run} {fig} {value:g} target {op} {target:g}: missed, known issue{note}")
        else:
            fig_bad += 1
            print(f"FIGURE FAIL {run} {fig} {value:g} target {op} {target:g}: missed")
    for run, fig in known_figs:
        if run in wanted and (run, fig) not in declared:
            problems.append(f"{known_file.name}: {run} {fig} is not in {FIGURES.name}")
    if not names:
        problems.append("no test results found")
    for problem in problems:
        print(f"summary: {problem}")
    print(f"known failures: {known_failed}")
    print(f"figures: {fig_ok} met or printed, {fig_known} known misses, {fig_bad} failed")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if (failed or fig_bad or problems) else 0


if __name__ == "__main__":
    sys.exit(main())
