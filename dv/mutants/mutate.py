#!/usr/bin/env python3
"""One-line RTL faults for make mutants (deliberate test bugs, applied to copies only).

  mutate.py candidates <file.sv>...     prints "<file>\t<kind>\t<line text>" for every line
                                         that a fault rule changes and that is unique in its
                                         file; kind is control or datapath
  mutate.py fault <line text>            prints the faulty text of a line (the first rule)
  mutate.py check <table>                checks the table against the tree: every old text
                                         found exactly once in its file, every new text one
                                         rule away from it, a test named for every mutant,
                                         at most two waivers; exits 1 naming each problem
  mutate.py run <table> <id> <out> [<build>]
                                         copies the tree to <out>/<id>/, applies mutant <id>
                                         of the table, builds its bench there in the build
                                         folder <build> (build unless given; the make
                                         variables of the calling make, so the compiler
                                         cache holds every object the line leaves alone)
                                         and runs its test (with test "-", the tests of the
                                         bench up to the first that fails, to choose one);
                                         writes <out>/<id>.result: KILLED (the test failed,
                                         the bench's cycle watchdog included), SURVIVED (it
                                         passed), or ERROR (old text missing, build error or
                                         wall-clock time-out: not a kill); with bench eqy,
                                         EQUIVALENT when eqy proves the mutated module
                                         equivalent to the original (not a kill either)
  mutate.py summary <table> <out>        prints one line per mutant and the figure lines;
                                         fails when the mutants killed plus those proved
                                         equivalent (benches eqy and proof) are below the
                                         target, or on a missing result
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
MAX_WAIVED = 2
TEST_TIMEOUT = 900
# Bench: (model to build first or None, make target prefix of a test, its result file), the
# paths inside the build folder {b} of the calling make (its BUILD). xor_boot is the XOR
# unit's bench (dv/xor), whose build target is made even when the build fails (the
# simulator is then missing: a build error).
# formal_sim runs the Verilator SVA bench of a block of dv/formal (the test is the block),
# formal its SymbiYosys proof (a counterexample kills; a time-out or an undecided task
# does not). proof runs the SymbiYosys proof of a block of dv/formal that shows the
# mutated line's changed case unreachable in the unmutated design (the test is the block):
# every task passing gives EQUIVALENT (not a kill; the reason column says which property),
# anything else SURVIVED.
BENCH = {
    "top_boot": ("{b}/top_boot/sim", "top-boot-", "{b}/results/top-boot-{}.result"),
    "codec_boot": ("{b}/codec_boot/obj/Vtb_codec", "codec-boot-",
                   "{b}/results/codec-boot-{}.result"),
    "top_datacenter": ("{b}/top_datacenter/sim", "top-datacenter-",
                       "{b}/results/top-datacenter-{}.result"),
    "codec_datacenter": ("{b}/codec_datacenter/obj/Vtb_codec", "codec-datacenter-",
                         "{b}/results/codec-datacenter-{}.result"),
    "xor_boot": ("{b}/xor_boot/built", "xor-boot-", "{b}/results/xor-boot-{}.result"),
    "formal_sim": (None, "formal-sim-", "{b}/formal_sim/{}.result"),
    "formal": (None, "formal-", "{b}/formal/{}.result"),
    "eqy": (None, "", ""),
    "proof": (None, "formal-", "{b}/formal/{}.result"),
}
# Benches whose survivors are proved equivalent by a tool; a reason on any other row is a
# waiver (at most MAX_WAIVED).
PROVED = ("eqy", "proof")

EQY_TIMEOUT = 900
# Packages that the modules of the table read (their files come before the module's).
EQY_PKGS = ["rtl/pkg/idn_cfg_pkg.sv", "rtl/pkg/idn_enc_pkg.sv"]


def eqy_proof(tree, row, log):
    """Equivalence of the mutant's module with the original (eqy, SBY strategy): the
    module of the file in its default configuration, as synthesized (SYNTHESIS defined,
    so assertions are not part of it). True when eqy proves every partition equivalent."""
    top = pathlib.Path(row["file"]).stem
    work = tree / "build" / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    sections = []
    for name, root in (("gold", pathlib.Path.cwd()), ("gate", tree.resolve())):
        files = " ".join(str(root / f) for f in EQY_PKGS + [row["file"]])
        sections.append(f"[{name}]\nread_slang -D SYNTHESIS {files} --top {top}\n"
                        f"prep -top {top}\n")
    cfg = work / "mutant.eqy"
    cfg.write_text("\n".join(sections) + "\n[strategy sby]\nuse sby\ndepth 5\n"
                   "engine smtbmc yices\n")
    try:
        rc = subprocess.run(["timeout", str(EQY_TIMEOUT), "eqy", "-f", "mutant.eqy"],
                            cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
    except OSError:
        return False
    return rc == 0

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


def squeeze(text):
    """A line's text with its runs of blanks as one space: the formatter realigns columns
    (the blanks before an = or a comment) when a neighbouring line changes."""
    return re.sub(r"\s+", " ", text.strip())


def find_line(tree, path, old):
    """Index of the one line of <tree>/<path> whose text is old: the one line with that text,
    else the one line with that text once blanks are squeezed; or an error message."""
    try:
        lines = open(f"{tree}/{path}").read().split("\n")
    except OSError:
        return None, None, f"{path} is missing"
    hits = [i for i, l in enumerate(lines) if l.strip() == old]
    if not hits:
        hits = [i for i, l in enumerate(lines) if squeeze(l) == squeeze(old)]
    if len(hits) != 1:
        return None, None, f"old text found {len(hits)} times in {path} (vanished or changed)"
    return lines, hits[0], None


def apply(tree, path, old, new):
    lines, idx, err = find_line(tree, path, old)
    if err:
        print(f"mutant: {err}: {old}")
        return 2
    line = lines[idx]
    lines[idx] = line[: len(line) - len(line.lstrip())] + new
    open(f"{tree}/{path}", "w").write("\n".join(lines))
    return 0


def read_table(path):
    """Rows of the table: id, file, kind, bench, test, old, new and an optional waiver."""
    rows = {}
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        cols = line.rstrip("\n").split("\t")
        if len(cols) not in (7, 8):
            raise ValueError(f"{path}: unparsed line: {line[:60]!r}")
        mid, path_, kind, bench, test, old, new = cols[:7]
        waiver = cols[7] if len(cols) == 8 else ""
        rows[mid] = dict(file=path_, kind=kind, bench=bench, test=test, old=old, new=new,
                         waiver=waiver)
    return rows


def known_failures():
    """Runs of dv/known_failures.txt: they fail without a fault, so they kill nothing."""
    names = set()
    for line in open("dv/known_failures.txt"):
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def check(table):
    rows = read_table(table)
    problems = []
    for mid, row in rows.items():
        _, _, err = find_line(".", row["file"], row["old"])
        if err:
            problems.append(f"{mid}: {err}: {row['old']}")
        if fault(row["old"]) != row["new"]:
            problems.append(f"{mid}: new text is not the first fault rule of the old text")
        if row["bench"] not in BENCH:
            problems.append(f"{mid}: unknown bench {row['bench']}")
        if row["test"] in ("", "-"):
            problems.append(f"{mid}: no test named")
        if BENCH.get(row["bench"], ("", "", ""))[1] + row["test"] in known_failures():
            problems.append(f"{mid}: its test {row['test']} is a known failure")
        if row["kind"] not in ("control", "datapath"):
            problems.append(f"{mid}: kind is not control or datapath")
    waived = [mid for mid, row in rows.items() if row["waiver"] and row["bench"] not in PROVED]
    for mid, row in rows.items():
        if row["bench"] in PROVED and not row["waiver"]:
            problems.append(f"{mid}: a proved mutant needs its reason")
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} waivers (at most {MAX_WAIVED})")
    if len(rows) != 30:
        problems.append(f"{len(rows)} mutants in the table (30 expected)")
    for p in problems:
        print(f"mutants: {p}")
    print(f"mutants: {len(rows)} mutants checked against the tree, {len(problems)} problems")
    return 1 if problems else 0


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for item in TREE:
        if os.path.isdir(item):
            shutil.copytree(item, tree / item)
        else:
            shutil.copy(item, tree / item)


def run(table, mid, out, bdir="build"):
    row = read_table(table)[mid]
    out = pathlib.Path(out)
    tree = out / mid
    result = out / f"{mid}.result"
    result.unlink(missing_ok=True)
    log = open(out / f"{mid}.log", "w")
    start = time.time()

    def finish(verdict, note):
        # The copy keeps its sources and test logs; its model objects go.
        for obj in tree.glob(f"{bdir}/*/obj"):
            shutil.rmtree(obj, ignore_errors=True)
        secs = int(time.time() - start)
        result.write_text(f"{mid} {verdict} {row['test']} {note}\n")
        print(f"mutant {mid}: {verdict} ({note}; {row['file']}; {secs} s)")
        print(f"time: mutant-{mid} {secs} s")
        return 0

    copy_tree(tree)
    if apply(str(tree), row["file"], row["old"], row["new"]) != 0:
        return finish("ERROR", "old text not found")
    target, prefix, result_path = (None if v is None else v.replace("{b}", bdir)
                                   for v in BENCH[row["bench"]])
    # The build and the tests run in the calling make's job pool (MAKEFLAGS) and with its
    # variables, so the mutant's model is built with the flags of the test builds.
    if target is not None:
        build = subprocess.run(["make", "--no-print-directory", "-C", str(tree), target],
                               stdout=log, stderr=subprocess.STDOUT)
        if build.returncode != 0:
            return finish("ERROR", "build error")
        if row["bench"] == "xor_boot" and not (tree / bdir / "xor_boot" / "sim").exists():
            return finish("ERROR", "build error")
    if row["bench"] == "eqy":
        if eqy_proof(tree, row, log):
            return finish("EQUIVALENT", "proved equivalent by eqy")
        return finish("SURVIVED", "eqy did not prove equivalence")
    if row["bench"] == "proof":
        # The proof is about the unmutated design: it runs in the tree itself, its outputs
        # in the mutant's build folder.
        proof_dir = (out / f"{mid}_proof").resolve()
        rc = subprocess.run(["make", "--no-print-directory", f"BUILD={proof_dir}",
                             f"formal-{row['test']}"], stdout=log,
                            stderr=subprocess.STDOUT).returncode
        res = proof_dir / "formal" / f"{row['test']}.result"
        lines = res.read_text().split("\n") if res.exists() else []
        verdicts = [l.split()[-1] for l in lines if l.strip()]
        if rc == 0 and verdicts and all(v == "PASS" for v in verdicts):
            return finish("EQUIVALENT", f"changed case proved unreachable by formal-{row['test']}")
        return finish("SURVIVED", f"formal-{row['test']} did not prove it")
    tests = [row["test"]]
    if row["test"] == "-":
        listed = subprocess.run(["make", "--no-print-directory", "-s", "-C", str(tree),
                                 f"print-runs-{row['bench']}"], capture_output=True, text=True)
        tests = [t for t in listed.stdout.split() if prefix + t not in known_failures()]
    verdicts = {}
    for test in tests:
        res = tree / result_path.format(test)
        res.unlink(missing_ok=True)
        try:
            rc = subprocess.run(["timeout", str(TEST_TIMEOUT), "make", "--no-print-directory",
                                 "-C", str(tree), prefix + test], stdout=log,
                                stderr=subprocess.STDOUT).returncode
        except OSError:
            rc = 1
        if rc != 0 or not res.exists():
            verdicts[test] = "ERROR"
            continue
        verdicts[test] = "FAIL" if " FAIL" in res.read_text() else "PASS"
        if row["bench"] == "formal":
            status = [p.read_text().split()[0] if p.read_text().split() else "ERROR"
                      for p in (tree / bdir / "formal").glob(f"{test}_*/status")]
            if "FAIL" in status:
                verdicts[test] = "FAIL"
            elif not status or any(st != "PASS" for st in status):
                verdicts[test] = "ERROR"
        # A bench of dv/formal that did not build has no run log: not a kill.
        if row["bench"] == "formal_sim" and not (tree / bdir / "formal_sim" / test /
                                                 "run.log").exists():
            verdicts[test] = "ERROR"
        if verdicts[test] == "FAIL":
            break
    killers = [t for t, v in verdicts.items() if v == "FAIL"]
    errors = [t for t, v in verdicts.items() if v == "ERROR"]
    if killers:
        return finish("KILLED", "killed by " + killers[0])
    if errors:
        return finish("ERROR", "time-out or no result: " + " ".join(errors))
    return finish("SURVIVED", "passed: " + " ".join(tests))


def summary(table, out):
    rows = read_table(table)
    killed = 0
    proved = 0
    missing = 0
    for mid, row in rows.items():
        res = pathlib.Path(out) / f"{mid}.result"
        if res.exists():
            verdict = res.read_text().split()[1]
        else:
            verdict = "ERROR"
            missing += 1
        killed += verdict == "KILLED"
        proved += verdict == "EQUIVALENT" and row["bench"] in PROVED
        if row["waiver"]:
            kind = "proved" if row["bench"] in PROVED else "waived"
            note = f" ({kind}: {row['waiver']})"
        else:
            note = ""
        print(f"{mid} {verdict:8} {row['bench']}/{row['test']} {row['file']}: {row['old']}{note}")
    if missing:
        print(f"mutants: {missing} mutants have no result")
    counts = {}
    for mid in rows:
        res = pathlib.Path(out) / f"{mid}.result"
        verdict = res.read_text().split()[1] if res.exists() else "ERROR"
        counts[verdict] = counts.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{n} {v.lower()}" for v, n in sorted(counts.items())))
    # The target counts the mutants killed and those proved equivalent by a tool (the
    # requirements let a survivor be proved equivalent; at most MAX_WAIVED are waived).
    print(f"figure: mutants_killed {killed} mutants")
    print(f"figure: mutants_killed_or_proved {killed + proved} mutants target >= {KILL_TARGET}")
    return 0 if killed + proved >= KILL_TARGET and not missing else 1


def main() -> int:
    cmd = sys.argv[1] if len(sys.argv) > 1 else ""
    if cmd == "candidates":
        candidates(sys.argv[2:])
        return 0
    if cmd == "fault":
        print(fault(sys.argv[2]))
        return 0
    if cmd == "check":
        return check(sys.argv[2])
    if cmd == "run":
        return run(*sys.argv[2:6])
    if cmd == "summary":
        return summary(*sys.argv[2:4])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
