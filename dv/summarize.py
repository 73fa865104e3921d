#!/usr/bin/env python3
"""Summarize test results: dv/summarize.py <results dir> <known failures> [<test> ...].

Reads the result files of the results folder (lines "<test> PASS" or "<test> FAIL", one
file per test run), prints one line per test, the figure lines found in the logs, and the
closing line "N passed, N failed". With test names, exactly those tests are judged: a named
test without a result fails (its build failed or it did not run), and results of other
tests are left out. A test listed in the known-failures file (first word of each
non-comment line) that fails is reported as a known failure and does not fail the run;
every other failure, an unparsed line, or no result at all fails it."""
import pathlib
import sys


def read_known(known_file: pathlib.Path) -> set:
    known = set()
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    return known


def main() -> int:
    results_dir = pathlib.Path(sys.argv[1])
    known_file = pathlib.Path(sys.argv[2])
    expected = sys.argv[3:]
    known = read_known(known_file)
    verdicts = {}
    bad = 0
    files = sorted(results_dir.glob("*.result"))
    for path in files:
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) != 2 or words[1] not in ("PASS", "FAIL"):
                print(f"summary: unparsed result line in {path.name}: {line!r}")
                bad += 1
                continue
            verdicts[words[0]] = words[1]
    names = expected if expected else sorted(verdicts)
    passed, failed, known_failed = 0, 0, 0
    for name in names:
        verdict = verdicts.get(name)
        if verdict == "PASS":
            passed += 1
            note = " (listed as a known failure: now passes)" if name in known else ""
            print(f"PASS {name}{note}")
        elif verdict == "FAIL" and name in known:
            known_failed += 1
            print(f"FAIL {name} (known issue, listed in {known_file})")
        else:
            failed += 1
            print(f"FAIL {name}" + ("" if verdict else " (no result: not built or not run)"))
    wanted = set(names)
    for log in sorted(results_dir.glob("*.log")):
        if expected and log.stem not in wanted:
            continue
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("figure:") or line.startswith("galois:"):
                print(f"{log.stem}: {line}")
    if not names:
        print("summary: no test results found")
        bad += 1
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if (failed or bad) else 0


if __name__ == "__main__":
    sys.exit(main())
