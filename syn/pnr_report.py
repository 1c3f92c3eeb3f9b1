#!/usr/bin/env python3
"""Per-unit layout table from the OpenROAD flow reports of make pnr."""
import functools
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

CORNERS = ("WC", "BC")
HEADER = ["unit", "commit", "attempts", "cells", "area um2", "macros", "WC setup ps", "WC hold ps", "BC setup ps",
          "BC hold ps", "all hold buffers", "DRC", "unrouted", "minutes", "peak GB", "step", "result"]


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


# PROGRESS OF A RUN
def step_logs(log_dir):
    return sorted(p for p in log_dir.glob("[0-9]_*.log"))


def stopped_step(log_dir):
    """The step that was running when the flow ended, else the last finished one."""
    logs = step_logs(log_dir)
    running = [p for p in logs if p.name.endswith(".tmp.log")]
    if running:
        return running[0].name[:-len(".tmp.log")], True
    if logs:
        return logs[-1].stem, False
    return "none", False


def first_error(paths):
    for path in paths:
        if path.is_file():
            for line in path.read_text(errors="replace").splitlines():
                match = re.search(r"\[ERROR ([A-Z]+-\d+)\]\s*(.*)", line)
                if match:
                    return f"{match.group(1)} {match.group(2).strip()}"[:70]
                if re.match(r"(ERROR|Error):", line):
                    return line.strip()[:70]
                match = re.match(r"Command terminated by signal (\d+)", line)
                if match:
                    return f"killed by signal {match.group(1)}"
    return None


def peak_gigabytes(log_dir, flow_log):
    peaks = []
    for path in list(log_dir.glob("*.log")) + [flow_log]:
        if not path.is_file():
            continue
        text = path.read_text(errors="replace")
        for match in re.finditer(r"Peak memory: (\d+)KB", text):
            peaks.append(int(match.group(1)) / 1024 / 1024)
        # A step that was cut off prints no summary, but the router reports its own peak as it goes.
        for match in re.finditer(r"peak = ([0-9.]+) \(MB\)", text):
            peaks.append(float(match.group(1)) / 1024)
    return f"{max(peaks):.1f}" if peaks else "-"


def hold_buffers(log_dir):
    """Hold buffers the resizer inserted in clock tree synthesis and after global routing."""
    if not (log_dir / "4_1_cts.log").is_file():
        return "-"
    count = 0
    for path in step_logs(log_dir):
        for match in re.finditer(r"Inserted (\d+) hold buffers", path.read_text(errors="replace")):
            count += int(match.group(1))
    return str(count)


def last_stage_figures(log_dir):
    """Cell count and WC slack estimates of the last step that wrote metrics."""
    cells, setup, hold = "-", "-", "-"
    for path in sorted(log_dir.glob("[0-9]_*.json")):
        table = json.loads(path.read_text())
        for key, value in table.items():
            if key.endswith("__design__instance__count__stdcell"):
                cells = str(value)
            elif key.endswith("__timing__setup__ws") and isinstance(value, (int, float)):
                setup = f"{value:.0f}*"
            elif key.endswith("__timing__hold__ws") and isinstance(value, (int, float)):
                hold = f"{value:.0f}*"
    return cells, setup, hold


def read_text(path):
    return path.read_text().split()[0] if path.is_file() else "-"


# ONE ROW PER ATTEMPT
# The row of one run and how it ended: passed, failed on its own, killed by a signal (for memory or for
# time, which counts as no attempt), or still running.
def attempt_row(base, unit):
    log_dir = base / "logs" / "asap7" / unit / "base"
    commit = read_text(base / f"{unit}.commit")
    seconds = read_text(base / f"{unit}.seconds")
    minutes = f"{int(seconds) / 60:.0f}" if seconds != "-" else "-"
    peak = peak_gigabytes(log_dir, base / f"{unit}.flow.log") if log_dir.is_dir() else "-"
    step, running = stopped_step(log_dir) if log_dir.is_dir() else ("none", False)
    holds = hold_buffers(log_dir) if log_dir.is_dir() else "-"
    try:
        final = metrics(log_dir, "6_report")
        route = metrics(log_dir, "5_2_route")
        cells = need(final, "finish__design__instance__count__stdcell", "6_report.json")
        area = need(final, "finish__design__instance__area", "6_report.json")
        macros = need(final, "finish__design__instance__count__macros", "6_report.json")
        drc = need(route, "detailedroute__route__drc_errors", "5_2_route.json")
        corner, unrouted = sta_results(log_dir / "unit_sta.log")
    except (ValueError, OSError) as error:
        cells, setup, hold = last_stage_figures(log_dir) if log_dir.is_dir() else ("-", "-", "-")
        cause = first_error([log_dir / f"{step}.tmp.log", log_dir / f"{step}.log", base / f"{unit}.flow.log"])
        # scripts/pnr.sh writes the run time when the flow has ended, whether it passed or not.
        if cause is not None and cause.startswith("killed by signal"):
            ended = "killed"
        elif seconds == "-":
            ended = "running"
        else:
            ended = "failed"
        if cause is None:
            cause = "still running or stopped without an error" if running or seconds == "-" else str(error)
        return [unit, commit, "", cells, "-", "-", setup, hold, "-", "-", holds, "-", "-", minutes, peak, step,
                f"FAIL ({cause})"], ended
    ok = drc == 0 and unrouted == 0 and all(s >= 0 and h >= 0 for s, h in corner.values())
    return [unit, commit, "", str(cells), f"{area:.0f}", str(macros),
            f"{corner['WC'][0]:.0f}", f"{corner['WC'][1]:.0f}",
            f"{corner['BC'][0]:.0f}", f"{corner['BC'][1]:.0f}", holds,
            str(drc), str(unrouted), minutes, peak, "routed", "PASS" if ok else "FAIL"], \
        "passed" if ok else "failed"


# LAYOUT INPUTS
# An attempt on an earlier commit counts when everything the unit layout reads is the same there as on the
# current commit: the RTL of the unit's hierarchy, the files of that hierarchy in the file list and their order,
# the shared flow files, the unit's own floorplan files and its own rows of the link table. The hierarchy comes
# from the current commit. It holds the unit's file and, in turn, every RTL file outside rtl/chk whose base name
# is an identifier in a file already taken, because every RTL file declares one module, interface or package
# named after the file. The flow parses every file of the list, but only the unit's hierarchy is elaborated.
REPO = Path(__file__).resolve().parent.parent
FILE_LIST = "rtl/iny_dcoh.f"
LINKS = "syn/unit_links.txt"
FLOW_FILES = ["syn/unit.mk", "syn/unit.sdc", "syn/canonicalize.tcl", "syn/asap7_macros.sv", "syn/unit_sta.tcl",
              "syn/unit_margin.py", "syn/columns.macros.tcl", "scripts/pnr.sh"]
UNIT_FILES = ["syn/{unit}.floorplan.mk", "syn/{unit}.macros.tcl"]
RTL_SUFFIXES = (".sv", ".svh", ".v")
# Comments and strings are skipped, so a file that only mentions a module in a comment does not pull in
# that module (iny_data_bank names iny_data in its comments).
TOKEN = re.compile(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"|([A-Za-z_][A-Za-z0-9_$]*)', re.S)


def git(*arguments):
    result = subprocess.run(["git", *arguments], cwd=REPO, capture_output=True)
    if result.returncode != 0:
        raise ValueError(f"git {' '.join(arguments)} failed: {result.stderr.decode().strip()}")
    return result.stdout


@functools.lru_cache(maxsize=None)
def tree(commit):
    """Object of every file of the commit, by path."""
    objects = {}
    for entry in git("ls-tree", "-r", "-z", "--full-tree", commit).split(b"\0"):
        if entry:
            info, path = entry.split(b"\t", 1)
            objects[path.decode()] = info.split()[2].decode()
    return objects


@functools.lru_cache(maxsize=None)
def contents(blob):
    return git("cat-file", "blob", blob).decode(errors="replace")


def identifiers(text):
    return {match.group(1) for match in TOKEN.finditer(text) if match.group(1)}


@functools.lru_cache(maxsize=None)
def hierarchy(unit, current):
    objects = tree(current)
    sources = defaultdict(list)
    for path in objects:
        if path.startswith("rtl/") and not path.startswith("rtl/chk/") and path.endswith(RTL_SUFFIXES):
            sources[Path(path).stem].append(path)
    if unit not in sources:
        raise ValueError(f"no RTL file of {unit} on {current[:7]}")
    found = set(sources[unit])
    pending = list(found)
    while pending:
        for name in identifiers(contents(objects[pending.pop()])):
            for path in sources.get(name, []):
                if path not in found:
                    found.add(path)
                    pending.append(path)
    return tuple(sorted(found))


def listed(objects, files):
    """The files of the list that are in the set, in the order of the list."""
    if FILE_LIST not in objects:
        return None
    words = []
    for line in contents(objects[FILE_LIST]).splitlines():
        if not re.match(r"\s*(#|$|\+|-)", line):
            words.extend(word for word in line.split() if word in files)
    return tuple(words)


def link_rows(objects, unit):
    if LINKS not in objects:
        return None
    rows = (line.split() for line in contents(objects[LINKS]).splitlines())
    return frozenset(" ".join(words) for words in rows if words[:1] == [unit])


def layout_inputs(unit, commit, current):
    """What the layout of the unit reads on the commit, for the unit's hierarchy on the current commit."""
    objects = tree(commit)
    files = hierarchy(unit, current)
    paths = list(files) + FLOW_FILES + [name.format(unit=unit) for name in UNIT_FILES]
    inputs = {path: objects.get(path) for path in paths}
    inputs[FILE_LIST] = listed(objects, files)
    inputs[LINKS] = link_rows(objects, unit)
    return inputs


def on_commit(row, unit, current):
    commit = row[HEADER.index("commit")]
    if commit in ("", "-") or commit.endswith("+"):
        return False
    if current.startswith(commit) or commit.startswith(current):
        return True
    return layout_inputs(unit, commit, current) == layout_inputs(unit, current, current)


def print_inputs(unit, current):
    inputs = layout_inputs(unit, current, current)
    for path, value in inputs.items():
        if path == FILE_LIST:
            print(f"{path} ({len(value)} of its files)" if value is not None else f"{path} (missing)")
        elif path == LINKS:
            print(f"{path} ({len(value)} rows)" if value is not None else f"{path} (missing)")
        elif value is not None:
            print(path)


# ONE ROW PER UNIT
# scripts/pnr.sh moves each earlier attempt of a unit whole to attempts/<unit>.<n>. The verdict of a unit comes
# only from its attempts on the current commit, or on an earlier one whose layout inputs are the same: the latest
# passing one, else the one that went furthest. The row keeps the commit the attempt ran on. A commit recorded
# with "+" ran on uncommitted changes and matches no commit. A unit with no pass on the current commit
# has the best attempt of other commits printed under it as an earlier row, which never counts.
def attempt_bases(work, unit):
    earlier = []
    for path in (work / "attempts").glob(f"{unit}.*"):
        number = path.name[len(unit) + 1:]
        if number.isdigit():
            earlier.append((int(number), path))
    bases = [path for _, path in sorted(earlier)]
    if (work / "logs" / "asap7" / unit).is_dir() or (work / f"{unit}.flow.log").is_file():
        bases.append(work)
    return bases


def progress(row, ended):
    step = row[HEADER.index("step")]
    return (ended == "passed", {"routed": "9", "none": "0"}.get(step, step))


def best_of(attempts):
    counted = sum(1 for _, ended in attempts if ended in ("passed", "failed"))
    best = max(range(len(attempts)), key=lambda index: (progress(*attempts[index]), index))
    row = list(attempts[best][0])
    row[HEADER.index("attempts")] = str(counted)
    return row


def unit_rows(work, unit, current):
    attempts = [attempt_row(base, unit) for base in attempt_bases(work, unit)]
    counts = [on_commit(row, unit, current) for row, _ in attempts]
    now = [attempt for attempt, count in zip(attempts, counts) if count]
    before = [attempt for attempt, count in zip(attempts, counts) if not count]
    if now:
        verdict = best_of(now)
    else:
        verdict = [unit, "-", "0"] + ["-"] * (len(HEADER) - 5) + ["none", f"FAIL (not run on {current[:7]})"]
    rows = [verdict]
    if before and verdict[-1] != "PASS":
        earlier = best_of(before)
        earlier[0] = "  earlier"
        earlier[-1] = f"({earlier[-1]})"
        rows.append(earlier)
    return rows


def main():
    arguments = sys.argv[1:]
    current = None
    inputs_of = None
    while arguments[:1] in (["--commit"], ["--inputs"]) and len(arguments) >= 2:
        if arguments[0] == "--commit":
            current = arguments[1]
        else:
            inputs_of = arguments[1]
        arguments = arguments[2:]
    if current is None:
        head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=Path(__file__).resolve().parent,
                              capture_output=True, text=True)
        current = head.stdout.strip() if head.returncode == 0 else None
    if (len(arguments) < 2 and inputs_of is None) or not current or not re.fullmatch(r"[0-9a-f]{7,40}", current):
        print("usage: pnr_report.py [--commit <hash of the current commit>] <work folder> <unit>...")
        print("       pnr_report.py [--commit <hash of the current commit>] --inputs <unit>")
        return 1
    try:
        current = git("rev-parse", "--verify", "--end-of-options", f"{current}^{{commit}}").decode().strip()
        if inputs_of is not None:
            print_inputs(inputs_of, current)
            return 0
        work = Path(arguments[0])
        units = arguments[1:]
        rows = []
        failed = 0
        for unit in units:
            unit_table = unit_rows(work, unit, current)
            failed += unit_table[0][-1] != "PASS"
            rows.extend(unit_table)
    except ValueError as error:
        print(f"pnr: {error}", file=sys.stderr)
        return 1
    widths = [max(len(r[i]) for r in [HEADER] + rows) for i in range(len(HEADER))]
    for row in [HEADER] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if any(row[HEADER.index("WC setup ps")].endswith("*") for row in rows):
        print("* WC estimate of the last step that finished, before routing")
    if any(row[0] == "  earlier" for row in rows):
        print("earlier: best attempt of the unit on other commits or on uncommitted changes, not a verdict")
    print(f"pnr: {len(units) - failed} passed, {failed} failed or not run on {current[:7]}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
