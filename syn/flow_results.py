#!/usr/bin/env python3
"""Print the README's results-table lines of the ASAP7 flow from the flow's own reports.

Usage: syn/flow_results.py [SYN_BUILD]   (default build/syn, the folder of syn/syn.mk)

Reads, where they exist:
  datacenter/reports/asap7/idn_datacenter/base/synth_stat.txt and
  datacenter/logs/asap7/idn_datacenter/base/idn_sta_synth.log     (make synth-top)
  units/.../idn_unit_<u>_datacenter/...                          (make synth-units)
  boot/.../idn_boot/... synth_stat.txt, idn_sta_synth.log         (make synth-boot)
  pnr/.../idn_unit_<u>_boot/... 5_2_route.log, 6_finish.rpt       (make pnr)
Each line is one table row: | figure | measured | target | make target |. A design whose
report is missing or cannot be parsed prints a "not run" row, and the script exits 1.
"""
import re
import sys
from pathlib import Path

BUILD = Path(sys.argv[1] if len(sys.argv) > 1 else "build/syn")
failed = False


def row(figure, measured, target, make_target):
    print(f"| {figure} | {measured} | {target} | {make_target} |")


def base(work, kind, nickname):
    return BUILD / work / kind / "asap7" / nickname / "base"


def cells_area(stat):
    """Cell count and chip area of the whole design (the last, hierarchical, figures)."""
    text = stat.read_text()
    cells = re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", text, re.M)
    area = re.findall(r"Chip area for top module '[^']*':\s*([\d.]+)", text)
    if not cells or not area:
        return None
    return int(cells[-1]), float(area[-1])


def slacks(log):
    """Worst slack per (corner, section, path group, path type) of OpenSTA report_checks
    output under the section headers of syn/sta_synth.tcl ("IDN corner <c>: <what>") or of
    the flow's final report ("finish report_checks ...", "Corner: <c>")."""
    result = {}
    corner = section = group = kind = None
    for line in log.read_text().splitlines():
        m = re.match(r"^IDN corner (WC|BC): (.*)$", line)
        if m:
            corner, section = m.group(1), m.group(2)
            continue
        if line.startswith("IDN ") or line.startswith("finish report_checks"):
            corner, section = None, line.strip()
            continue
        m = re.match(r"^Corner:\s*(\S+)", line)
        if m:
            corner = m.group(1)
        m = re.match(r"^Path Group:\s*(\S+)", line)
        if m:
            group = m.group(1)
        m = re.match(r"^Path Type:\s*(\S+)", line)
        if m:
            kind = m.group(1)
        m = re.match(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
        if m and group and kind and section:
            key = (corner, section, group, kind)
            value = float(m.group(1))
            result[key] = min(value, result.get(key, value))
    return result


def synth_rows(work, nickname, label, make_target):
    global failed
    stat = base(work, "reports", nickname) / "synth_stat.txt"
    log = base(work, "logs", nickname) / "idn_sta_synth.log"
    if not stat.is_file() or not log.is_file():
        row(f"{label}: synthesis and timing", "not run", "-", make_target)
        failed = True
        return
    ca = cells_area(stat)
    found = {k: v for k, v in slacks(log).items() if "per clock" in k[1]}
    if ca is None or not found:
        row(f"{label}: synthesis and timing", "reports not parsed", "-", make_target)
        failed = True
        return
    row(f"{label}: cells / area (um^2)", f"{ca[0]:,} / {ca[1]:,.0f}", "-", make_target)
    for (corner, _, group, kind), value in sorted(found.items()):
        check = "setup" if kind == "max" else "hold"
        clock = "clock crossings" if group == "path" else group
        row(f"{label}: worst {check} slack {clock} {corner} (ps, before placement)",
            f"{value:+.1f}", ">= 0", make_target)


def pnr_rows(nickname, label):
    global failed
    route = base("pnr", "logs", nickname) / "5_2_route.log"
    final = base("pnr", "reports", nickname) / "6_finish.rpt"
    if not route.is_file() or not final.is_file():
        row(f"{label}: layout", "not run", "-", "pnr")
        failed = True
        return
    viol = re.findall(r"Number of violations = *(\d+)", route.read_text())
    found = slacks(final)
    if not viol or not found:
        row(f"{label}: layout", "reports not parsed", "-", "pnr")
        failed = True
        return
    row(f"{label}: router violations", viol[-1], "0", "pnr")
    worst = {}
    for (_, _, _, kind), value in found.items():
        worst[kind] = min(value, worst.get(kind, value))
    for kind, value in sorted(worst.items()):
        check = "setup" if kind == "max" else "hold"
        row(f"{label}: worst {check} slack, WC and BC (ps, routed)", f"{value:+.1f}",
            ">= 0", "pnr")


synth_rows("datacenter", "idn_datacenter", "datacenter top", "synth-top")
synth_rows("boot", "idn_boot", "boot top", "synth-boot")
for unit_dir in sorted((BUILD / "pnr" / "logs" / "asap7").glob("idn_unit_*_boot")):
    pnr_rows(unit_dir.name, unit_dir.name[len("idn_unit_"):-len("_boot")] + " (boot)")
if not (BUILD / "pnr" / "logs" / "asap7").is_dir():
    row("boot units: layout", "not run", "-", "pnr")
    failed = True
sys.exit(1 if failed else 0)
