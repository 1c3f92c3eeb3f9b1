#!/usr/bin/env python3
"""Per-unit layout table from the OpenROAD flow reports of make pnr."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def metrics(log_dir, step):
    path = log_dir / f"{step}.json"
    if not path.is_file():
        raise ValueError(f"missing {path}")
    return json.loads(path.read_text())


def need(table, key, source):
    if key not in table:
        raise ValueError(f"no {key} in {source}")
    return table[key]


def sta_results(sta_log):
    if not sta_log.is_file():
        raise ValueError(f"missing {sta_log}")
    found = {}
    unrouted = None
    for line in sta_log.read_text().splitlines():
        match = re.match(r"iny slack (\w+) setup (\S+) hold (\S+)$", line)
        if match:
            found[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        match = re.match(r"iny unrouted (\d+)$", line)
        if match:
            unrouted = int(match.group(1))
    for corner in CORNERS:
        if corner not in found:
            raise ValueError(f"no {corner} slack in {sta_log}")
    if unrouted is None:
        raise ValueError(f"no unrouted-net count in {sta_log}")
    return found, unrouted


def unit_row(work, unit):
    log_dir = work / "logs" / "asap7" / unit / "base"
    final = metrics(log_dir, "6_report")
    route = metrics(log_dir, "5_2_route")
    cells = need(final, "finish__design__instance__count__stdcell", "6_report.json")
    area = need(final, "finish__design__instance__area", "6_report.json")
    macros = need(final, "finish__design__instance__count__macros", "6_report.json")
    drc = need(route, "detailedroute__route__drc_errors", "5_2_route.json")
    corner, unrouted = sta_results(log_dir / "unit_sta.log")
    seconds = int((work / f"{unit}.seconds").read_text().split()[0])
    ok = drc == 0 and unrouted == 0 and all(s >= 0 and h >= 0 for s, h in corner.values())
    return [unit, str(cells), f"{area:.0f}", str(macros),
            f"{corner['WC'][0]:.0f}", f"{corner['WC'][1]:.0f}",
            f"{corner['BC'][0]:.0f}", f"{corner['BC'][1]:.0f}",
            str(drc), str(unrouted), f"{seconds / 60:.0f}", "PASS" if ok else "FAIL"]


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ["unit", "cells", "area um2", "macros", "WC setup ps", "WC hold ps",
              "BC setup ps", "BC hold ps", "DRC", "unrouted", "minutes", "result"]
    rows = []
    failed = 0
    for unit in units:
        try:
            row = unit_row(work, unit)
        except (ValueError, OSError) as error:
            row = [unit] + ["-"] * (len(header) - 2) + [f"FAIL ({error})"]
        if not row[-1].startswith("PASS"):
            failed += 1
        rows.append(row)
    widths = [max(len(r[i]) for r in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"pnr: {len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
