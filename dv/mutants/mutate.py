#!/usr/bin/env python3
"""One-line RTL faults for make mutants (deliberate test bugs, applied to copies only).

  mutate.py candidates <file.sv>...     prints "<file>\t<kind>\t<line text>" for every line
                                         that a fault rule changes and that is unique in its
                                         file; kind is control or datapath
  mutate.py fault <line text>            prints the faulty text of a line (the first rule)
  mutate.py apply <tree> <file> <old> <new>
                                         replaces the one line of <tree>/<file> whose text
                                         (without indentation) is <old> by <new>; exits 2
                                         when the line is not found exactly once
  mutate.py run <table> <id> <out>       copies the tree to <out>/<id>/, applies mutant <id>
                                         of the table, builds its bench there and runs its
                                         test (or, with test "-", the tests of the bench up
                                         to the first that fails);
                                         writes <out>/<id>.result: KILLED (the test failed),
                                         SURVIVED (it passed), or ERROR (old text missing,
                                         build error or time-out: not a kill)
  mutate.py summary <table> <out>        prints one line per mutant and the figure line;
                                         fails below the target
The fault rules swap one operator or constant, in this order."""
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

TREE = ["Makefile", "rtl", "dv", "lint", "syn", "sw"]
KILL_TARGET = 28
TEST_TIMEOUT = 900
# Mutant builds: no coverage, no C++ optimization (they build in a fraction of the time;
# the boot tests run a few seconds either way).
MUTANT_MAKE_VARS = ["TOP_COVERAGE=", "CODEC_COVERAGE=", "TOP_OPT=-O0", "CODEC_OPT=-O0"]
BENCH = {
    "top_boot": ("build/top_boot/sim", "top-boot-"),
    "codec_boot": ("build/codec_boot/obj/Vtb_codec", "codec-boot-"),
}

RULES = [
    (r" == ", " != "), (r" != ", " == "), (r"&&", "||"), (r"\|\|", "&&"),
    (r" < ", " <= "), (r" > ", " >= "), (r" \+ ", " - "), (r" - ", " + "),
    (r" \^ ", " | "), (r" & ", " | "), (r" \| ", " & "), (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"), (r"'1\b", "'0"), (r"~", ""), (r"!(?!=)", ""),
]
CONTROL_WORDS = re.compile(
    r"^(if|case)$|valid|ready|state|_st$|^st_|cnt|count|credit|grant|gnt|req|_ack$|^ack|full"
    r"|empty|busy|done|pend|^en$|_en$|sel|ptr|push|pop|last|start|stop|timeout|tmo|fire"
    r"|hold|stall|abort|flush")
KEYWORDS = {"if", "else", "case", "begin", "end", "assign"}
SKIP = re.compile(r"^\s*(//|input|output|inout|logic|localparam|parameter|typedef|module"
                  r"|import|`|assert|assume|cover|\$|initial|genvar|function|task|end|for\b)")


def fault(text: str):
    for pat, rep in RULES:
        new, n = re.subn(pat, rep, text, count=1)
        if n:
            return new
    return None


def candidates(paths):
    for path in paths:
        lines = [l.rstrip("\n") for l in open(path)]
        stripped = [l.strip() for l in lines]
        in_assert = False
        for text in stripped:
            if re.search(r"\bassert\b|\bassume\b|\bproperty\b", text):
                in_assert = not text.endswith(";")
                continue
            if in_assert:
                in_assert = not text.endswith(";")
                continue
            code = text.split("//")[0].rstrip()
            if not code or SKIP.match(code) or stripped.count(text) != 1:
                continue
            if not re.search(r"<=|[^=!<>]=[^=]|==|!=|&&|\|\|", code):
                continue
            if fault(code) is None:
                continue
            names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\.\w+|'\w+|\d+'\w+", "", code))
            words = [w for w in names if w not in KEYWORDS]
            # Elaboration-time parameter checks and constant expressions are not test
            # bugs: a fault there stops the build.
            if "check" in code or "$bits" in code or all(w.upper() == w for w in words):
                continue
            control = any(CONTROL_WORDS.search(w) for w in names)
            kind = "control" if control else "datapath"
            print(f"{path}\t{kind}\t{text}")


def apply(tree, path, old, new):
    full = f"{tree}/{path}"
    try:
        lines = open(full).read().split("\n")
    except OSError:
        print(f"mutant: {path} is missing")
        return 2
    hits = [i for i, l in enumerate(lines) if l.strip() == old]
    if len(hits) != 1:
        print(f"mutant: old text found {len(hits)} times in {path} (vanished or changed): {old}")
        return 2
    line = lines[hits[0]]
    lines[hits[0]] = line[: len(line) - len(line.lstrip())] + new
    open(full, "w").write("\n".join(lines))
    return 0


def read_table(path):
    rows = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        mid, path_, kind, bench, test, old, new = line.rstrip("\n").split("\t")
        rows[mid] = dict(file=path_, kind=kind, bench=bench, test=test, old=old, new=new)
    return rows


def run(table, mid, out):
    row = read_table(table)[mid]
    out = pathlib.Path(out)
    tree = out / mid
    result = out / f"{mid}.result"
    result.unlink(missing_ok=True)
    log = open(out / f"{mid}.log", "w")
    start = time.time()

    def finish(verdict, note):
        secs = int(time.time() - start)
        result.write_text(f"{mid} {verdict} {row['test']} {note}\n")
        print(f"mutant {mid}: {verdict} ({note}; {row['file']}; {secs} s)")
        print(f"time: mutant-{mid} {secs} s")
        return 0

    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in TREE:
        if os.path.isdir(item):
            shutil.copytree(item, tree / item)
        else:
            shutil.copy(item, tree / item)
    if apply(str(tree), row["file"], row["old"], row["new"]) != 0:
        return finish("ERROR", "old text not found")
    target, prefix = BENCH[row["bench"]]
    jobs = os.environ.get("MUTANT_JOBS", "2")
    build = subprocess.run(["make", "--no-print-directory", "-C", str(tree), target,
                            f"JOBS={jobs}"] + MUTANT_MAKE_VARS, stdout=log,
                           stderr=subprocess.STDOUT)
    if build.returncode != 0:
        return finish("ERROR", "build error")
    tests = [row["test"]]
    if row["test"] == "-":
        listed = subprocess.run(["make", "--no-print-directory", "-s", "-C", str(tree),
                                 f"print-runs-{row['bench']}"], capture_output=True, text=True)
        tests = listed.stdout.split()
    killers = []
    for test in tests:
        try:
            # timeout ends the whole process group of the test (make and simulator).
            rc = subprocess.run(["timeout", str(TEST_TIMEOUT), "make", "--no-print-directory",
                                 "-C", str(tree), prefix + test], stdout=log,
                                stderr=subprocess.STDOUT).returncode
        except OSError:
            rc = 1
        if rc != 0:
            continue
        res = tree / "build" / "results" / f"{prefix}{test}.result"
        if rc == 0 and res.exists() and res.read_text().split()[1] == "FAIL":
            killers.append(test)
            break
    if row["test"] == "-":
        return finish("KILLED" if killers else "SURVIVED", "killed by: " + " ".join(killers))
    if killers:
        return finish("KILLED", f"test {row['test']} failed")
    return finish("SURVIVED", f"test {row['test']} passed")


def summary(table, out):
    rows = read_table(table)
    killed = 0
    for mid, row in rows.items():
        res = pathlib.Path(out) / f"{mid}.result"
        verdict = res.read_text().split()[1] if res.exists() else "ERROR"
        killed += verdict == "KILLED"
        print(f"{mid} {verdict:8} {row['bench']}/{row['test']} {row['file']}: {row['old']}")
    print(f"figure: mutants_killed {killed} mutants target >= {KILL_TARGET}")
    return 0 if killed >= KILL_TARGET else 1


def main() -> int:
    cmd = sys.argv[1]
    if cmd == "candidates":
        candidates(sys.argv[2:])
        return 0
    if cmd == "fault":
        print(fault(sys.argv[2]))
        return 0
    if cmd == "apply":
        return apply(*sys.argv[2:6])
    if cmd == "run":
        return run(*sys.argv[2:5])
    if cmd == "summary":
        return summary(*sys.argv[2:4])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
