#!/usr/bin/env python3
"""Print the datacenter unit table of doc/synthesis.rst from the flow's reports of make synth.

Usage: syn/unit_table.py SYN_BUILD UNIT:INSTANCES...

For each unit (a wrapper idn_unit_<unit> of syn/units, run by make synth-unit-<unit>) it
reads units/reports/.../idn_unit_<unit>_datacenter/base/synth_stat.txt and
units/logs/.../idn_unit_<unit>_datacenter/base/idn_sta_synth.log (syn/sta_synth.tcl) and
prints its cells and area, then the worst setup slack per clock at WC, the worst
register-to-register setup slack at WC and the worst hold slack per clock at BC, each with
the start and end point of its path. Then the sum of cells and area
over the instances of the datacenter top (INSTANCES per unit; 0 for a unit not in the top).
A unit whose reports are missing prints "not run", and the script exits 1.
"""
import re
import sys
from pathlib import Path

BUILD = Path(sys.argv[1])
UNITS = [(u, int(n)) for u, n in (a.split(":") for a in sys.argv[2:])]


def base(kind, unit):
    return BUILD / "units" / kind / "asap7" / f"idn_unit_{unit}_datacenter" / "base"


def cells_area(stat):
    text = stat.read_text()
    cells = re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", text, re.M)
    area = re.findall(r"Chip area for top module '[^']*':\s*([\d.]+)", text)
    if not cells or not area:
        return None
    return int(cells[-1]), float(area[-1])


def paths(log):
    """(corner, check, group) -> (slack, start, end) of the "per clock" sections and of
    the worst register-to-register section."""
    result = {}
    corner = check = group = start = end = None
    for line in log.read_text().splitlines():
        m = re.match(r"^IDN corner (WC|BC): worst (setup|hold) path per clock", line)
        if m:
            corner, check = m.groups()
            continue
        if line.startswith("IDN corner WC: worst register-to-register setup path"):
            corner, check = "WC", "r2r setup"
            continue
        if line.startswith("IDN "):
            corner = check = None
            continue
        m = re.match(r"^(Startpoint|Endpoint|Path Group):\s*(\S+)", line)
        if m:
            if m.group(1) == "Startpoint":
                start = m.group(2)
            elif m.group(1) == "Endpoint":
                end = m.group(2)
            else:
                group = m.group(2)
        m = re.match(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
        if m and corner:
            key = (corner, check, "crossing" if group == "path" else group)
            value = float(m.group(1))
            if key not in result or value < result[key][0]:
                result[key] = (value, start, end)
    return result


failed = False
missing = False
total_cells = 0
total_area = 0.0
for unit, count in UNITS:
    stat = base("reports", unit) / "synth_stat.txt"
    log = base("logs", unit) / "idn_sta_synth.log"
    if not stat.is_file() or not log.is_file():
        print(f"{unit}: not run (make synth-unit-{unit})")
        failed = missing = True
        continue
    ca = cells_area(stat)
    found = paths(log)
    if ca is None or not found:
        print(f"{unit}: reports not parsed")
        failed = missing = True
        continue
    total_cells += ca[0] * count
    total_area += ca[1] * count
    print(f"{unit} (x{count}): {ca[0]:,} cells, {ca[1]:,.0f} um^2")
    for (corner, check, group), (value, start, end) in sorted(found.items()):
        if (corner, check) in (("WC", "setup"), ("WC", "r2r setup"), ("BC", "hold")):
            print(f"  {check} {corner} {group}: {value:+.1f} ps  {start} -> {end}")
            if value < 0:
                failed = True
print(f"datacenter top, summed over instances: {total_cells:,} cells, {total_area:,.0f} um^2"
      + (" (incomplete)" if missing else ""))
sys.exit(1 if failed else 0)
