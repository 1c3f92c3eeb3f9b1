#!/usr/bin/env python3
"""Core margin in microns that gives a unit's die edge room for all of its pins."""
import math
import re
import sys
from pathlib import Path

PINS_PER_UM = 10.0  # pin positions per micron of die edge on the flow's two pin layers
PIN_SLACK = 1.25    # positions kept free for the pin placer
MIN_MARGIN_UM = 2.0


def main():
    netlist, stat, utilization = Path(sys.argv[1]), Path(sys.argv[2]), float(sys.argv[3])
    pins = 0
    for match in re.finditer(r"^\s*(input|output|inout)\s+(\[(\d+):(\d+)\]\s+)?[^;]+;", netlist.read_text(), re.M):
        names = match.group(0).split(None, 2 if match.group(2) is None else 2)[-1]
        width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
        pins += width * len([n for n in names.rstrip(";").split(",") if n.strip()])
    area = None
    for line in stat.read_text().splitlines():
        found = re.search(r"Chip area for (module|top module) '\\\\?[^']+':\s*([0-9.]+)", line)
        if found:
            area = float(found.group(2))
    if pins == 0 or area is None:
        sys.exit(f"unit_margin: no ports in {netlist} or no chip area in {stat}")
    core_side = math.sqrt(area / (utilization / 100.0))
    needed_side = pins * PIN_SLACK / PINS_PER_UM / 4.0
    margin = max(MIN_MARGIN_UM, math.ceil((needed_side - core_side) / 2.0))
    print(f"{margin:.0f}")


if __name__ == "__main__":
    main()
