#!/usr/bin/env python3
"""Summarize test results: reads every build/results/*.result file (lines "<test> PASS" or
"<test> FAIL"), prints one line per test, the figure lines found in the logs, and the
closing line "N passed, N failed". A test listed in the known-failures file (first word of
each non-comment line) that fails is reported as a known failure and does not fail the
run; every other failure, an unparsed line, or no result at all fails it."""
import pathlib
import sys


def main() -> int:
    results_dir = pathlib.Path(sys.argv[1])
    known_file = pathlib.Path(sys.argv[2])
    known = set()
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                known.add(line.split()[0])
    passed, failed, known_failed, bad = 0, 0, 0, 0
    files = sorted(results_dir.glob("*.result"))
    for path in files:
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) != 2 or words[1] not in ("PASS", "FAIL"):
                print(f"summary: unparsed result line in {path.name}: {line!r}")
                bad += 1
                continue
            name, verdict = words
            if verdict == "PASS":
                passed += 1
                note = " (listed as a known failure: now passes)" if name in known else ""
                print(f"PASS {name}{note}")
            elif name in known:
                known_failed += 1
                print(f"FAIL {name} (known issue, listed in {known_file})")
            else:
                failed += 1
                print(f"FAIL {name}")
    for log in sorted(results_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("figure:") or line.startswith("galois:"):
                print(f"{log.stem}: {line}")
    if not files:
        print("summary: no test results found")
        bad += 1
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed + known_failed} failed")
    return 1 if (failed or bad) else 0


if __name__ == "__main__":
    sys.exit(main())
