#!/usr/bin/env python3
"""Summarizes the synthesis and OpenSTA reports of make synth."""
import re
import sys
from pathlib import Path

CLOCK_PS = 2353


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def unit_of(pin):
    name = pin.split(" ")[0].replace("\\", "")
    parts = re.split(r"[./]", name)
    if len(parts) <= 1:
        return "top port" if len(parts) == 1 else name
    return ".".join(parts[:-1][:3])


def pin_of(point):
    return point.split(" ")[0].replace("\\", "")


def total_slack(text):
    match = re.search(r"tns(?: max)?\s+(-?[\d.]+)", text)
    if not match:
        fail("no total negative slack in sta_tns.rpt")
    return match.group(1)


def cell_summary(text):
    cells = None
    area = None
    macros = 0
    for line in text.splitlines():
        match = (re.match(r"\s*Number of cells:\s+(\d+)\s*$", line)
                 or re.match(r"\s*(\d+)\s+(?:[-\d.eE+]+\s+)?cells\s*$", line))
        if match and cells is None:
            cells = int(match.group(1))
            continue
        match = re.match(r"\s*Chip area for (?:top )?module '\\?iny_dcoh':\s+([\d.]+)", line)
        if match:
            area = float(match.group(1))
            continue
        match = re.match(r"\s*(\d+)\s+(?:[-\d.eE+]+\s+)?(fake\w+)\s*$", line)
        if match:
            macros += int(match.group(1))
    if cells is None or area is None:
        fail("cell count or area not found in synth_stat.txt")
    return cells, area, macros


def worst_slack(text, report):
    match = re.search(r"worst slack(?: (?:max|min))?\s+(-?[\d.]+|INF)", text)
    if not match:
        fail(f"no worst slack in {report}")
    return match.group(1)


def setup_paths(text):
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.splitlines()[0]
        end = re.search(r"Endpoint: (.*)", block)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block, re.M)
        if not end or not slack:
            fail("unparsed path in sta_setup_paths.rpt")
        paths.append((float(slack.group(1)), pin_of(start), pin_of(end.group(1))))
    if not paths:
        fail("no paths in sta_setup_paths.rpt")
    return paths


def named_paths(text):
    paths = []
    for block in text.split("Named: ")[1:]:
        name = block.split()[0]
        if " no match for " in block.splitlines()[0]:
            fail(f"named path {name}: {block.splitlines()[0].split(' no match for ')[1]} matches nothing")
        start = re.search(r"Startpoint: (.*)", block)
        end = re.search(r"Endpoint: (.*)", block)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block, re.M)
        if not start or not end or not slack:
            fail(f"unparsed named path {name} in sta_named_paths.rpt")
        paths.append((name, float(slack.group(1)), pin_of(start.group(1)), pin_of(end.group(1))))
    if not paths:
        fail("no named paths in sta_named_paths.rpt")
    return paths


def main():
    reports = Path(sys.argv[1])
    cells, area, macros = cell_summary(read(reports / "synth_stat.txt"))
    setup = worst_slack(read(reports / "sta_worst_setup.rpt"), "sta_worst_setup.rpt")
    hold = worst_slack(read(reports / "sta_worst_hold.rpt"), "sta_worst_hold.rpt")
    tns = total_slack(read(reports / "sta_tns.rpt"))
    paths = setup_paths(read(reports / "sta_setup_paths.rpt"))
    named = named_paths(read(reports / "sta_named_paths.rpt"))

    print(f"synth: cells {cells}, area {area:.0f} um2, macros {macros}")
    print(f"synth: worst setup slack {setup} ps at {CLOCK_PS} ps, total {tns} ps, "
          f"worst hold slack {hold} ps (ideal clock)")
    print(f"synth: full build {'exceeds' if cells > 40000 else 'is within'} 40,000 cells")
    print("synth: worst setup paths (slack ps, start unit -> end unit, start point -> end point)")
    for slack, start, end in paths:
        print(f"  {slack:9.1f}  {unit_of(start)} -> {unit_of(end)}")
        print(f"             {start} -> {end}")
    print("synth: named paths (slack ps, name, start point -> end point)")
    for name, slack, start, end in named:
        print(f"  {slack:9.1f}  {name}")
        print(f"             {start} -> {end}")


if __name__ == "__main__":
    main()
