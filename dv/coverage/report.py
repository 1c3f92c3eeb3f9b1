#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict

SEP_KEY = "\001"
SEP_VALUE = "\002"


def parse_database(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as db:
        for number, text in enumerate(db, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split(SEP_KEY):
                if not item:
                    continue
                key, _, value = item.partition(SEP_VALUE)
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def parse_exclusions(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r'^(\S+):(\d+)(?:-(\d+))?\s+(line|branch|if|all)\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                raise ValueError(f'{path}:{number}: expected FILE:LINE[-LINE] line|branch|if|all "TEXT" REASON')
            first = int(match.group(2))
            last = int(match.group(3) or first)
            # The first line must still hold the quoted text, so a row left behind by an edit fails.
            try:
                with open(match.group(1), encoding="utf-8") as source:
                    lines = source.read().splitlines()
            except OSError:
                raise ValueError(f"{path}:{number}: cannot read {match.group(1)}")
            if first > len(lines) or match.group(5) not in lines[first - 1]:
                raise ValueError(f'{path}:{number}: {match.group(1)}:{first} no longer holds "{match.group(5)}"')
            rows.append({"file": match.group(1), "first": first, "last": last, "kind": match.group(4),
                         "reason": match.group(6), "where": f"{path}:{number}", "used": 0})
    return rows


def planned_covers(path):
    # cover-point names in the test plan, written as ``cp_name``
    with open(path, encoding="utf-8") as plan:
        return set(re.findall(r"``(cp_\w+)``", plan.read()))


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def excluded(rows, file, line, kind, arm=""):
    # kind "if" takes only the if arm of a branch, not its else
    for row in rows:
        wanted = row["kind"] in (kind, "all") or (row["kind"] == "if" and kind == "branch" and arm == "if")
        if row["file"] == file and row["first"] <= line <= row["last"] and wanted:
            row["used"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--database", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--holes", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    try:
        points = parse_database(args.database)
        rows = parse_exclusions(args.exclusions)
        plan = planned_covers(args.plan)
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 2

    # DESIGN POINTS
    # Every instance of a unit counts as one: a point is hit when any instance hit it.
    design = [p for p in points
              if p.get("f", "").startswith("rtl/") and not p["f"].startswith("rtl/chk/")
              and p.get("t") in ("line", "branch")]
    line_count = defaultdict(int)
    branch_count = defaultdict(int)
    branch_text = {}
    for p in design:
        if p["t"] == "line":
            for line in span_lines(p.get("S"), int(p["l"])):
                line_count[(p["f"], line)] = max(line_count[(p["f"], line)], p["count"])
        # A branch is every decision outcome: if and else arms, both sides of ?:, each case item.
        if p["t"] == "branch" or p.get("o", "block") != "block":
            key = (p["f"], int(p["l"]), int(p.get("n", 0)), p.get("o", ""))
            branch_count[key] += p["count"]
            branch_text[key] = p.get("o", "")

    files = sorted({key[0] for key in line_count} | {key[0] for key in branch_count})
    figures = {f: [0, 0, 0, 0, 0, 0] for f in files}  # lines hit, total, excluded; branches the same
    holes = defaultdict(list)
    for (file, line), count in line_count.items():
        if excluded(rows, file, line, "line"):
            figures[file][2] += 1
            continue
        figures[file][1] += 1
        if count:
            figures[file][0] += 1
        else:
            holes[file].append((line, "line"))
    for key, count in branch_count.items():
        file, line = key[0], key[1]
        if excluded(rows, file, line, "branch", branch_text[key]):
            figures[file][5] += 1
            continue
        figures[file][4] += 1
        if count:
            figures[file][3] += 1
        else:
            holes[file].append((line, f"branch {branch_text[key]}"))

    # REPORT
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':40} {'lines':>17} {'branches':>17} {'excl':>5}")
    total = [0] * 6
    for file in files:
        f = figures[file]
        total = [a + b for a, b in zip(total, f)]
        print(f"{file:40} {f[0]:5}/{f[1]:5} {percent(f[0], f[1]):5.1f}% {f[3]:5}/{f[4]:5} "
              f"{percent(f[3], f[4]):5.1f}% {f[2] + f[5]:5}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[3], total[4])
    print(f"{'total':40} {total[0]:5}/{total[1]:5} {line_pct:5.1f}% {total[3]:5}/{total[4]:5} "
          f"{branch_pct:5.1f}% {total[2] + total[5]:5}")

    with open(args.holes, "w", encoding="utf-8") as out:
        for file in files:
            try:
                with open(file, encoding="utf-8") as source:
                    text = source.read().splitlines()
            except OSError:
                text = []
            for line, what in sorted(holes[file]):
                code = text[line - 1].strip() if 0 < line <= len(text) else ""
                out.write(f"{file}:{line}: {what}: {code}\n")
    print(f"holes: {sum(len(h) for h in holes.values())} points not hit, listed in {args.holes}")

    # COVER POINTS
    covers = defaultdict(int)
    for p in points:
        if p.get("t") == "user" and p.get("f", "").startswith("rtl/chk/"):
            covers[p.get("o", "")] += p["count"]
    missing = sorted(plan - set(covers))
    unplanned = sorted(set(covers) - plan)
    not_hit = sorted(name for name in plan & set(covers) if covers[name] == 0)
    print(f"cover points: {len(plan) - len(missing) - len(not_hit)} of {len(plan)} hit")
    for name in sorted(covers):
        print(f"  {name:44} {covers[name]:>10}")
    for name in missing:
        print(f"  MISSING {name}: in the test plan but not in the database")
    for name in unplanned:
        print(f"  UNPLANNED {name}: in a checker but not in the test plan")
    for name in not_hit:
        print(f"  NOT HIT {name}")

    # EXCLUSIONS
    stale = [row for row in rows if row["used"] == 0]
    for row in stale:
        print(f"  STALE {row['where']}: {row['file']}:{row['first']} matches no point")

    # VERDICTS
    passed = failed = 0
    verdicts = [
        ("lines", line_pct >= args.target and not stale, f"{line_pct:.1f}% against {args.target:.0f}%"),
        ("branches", branch_pct >= args.target and not stale, f"{branch_pct:.1f}% against {args.target:.0f}%"),
        ("cover points", not missing and not unplanned and not not_hit and plan,
         f"{len(not_hit)} not hit, {len(missing)} missing, {len(unplanned)} unplanned"),
    ]
    for name, ok, detail in verdicts:
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
        passed += bool(ok)
        failed += not ok
    print(f"report: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
