#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import sys

PACKAGE = "iny_mutant_pkg"
SELECTOR = "mutant"
FILE_LIST = "iny_dcoh.f"


def read_table(path):
    rows = []
    with open(path) as table:
        for text in table:
            text = text.rstrip("\n")
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            if len(fields) < 7:
                continue
            rows.append({"id": fields[0], "file": fields[1], "line": fields[2], "old": fields[3],
                         "new": fields[4], "test": fields[6]})
    return rows


# PLACE CHECK
# The old text must be on the row's own line and nowhere else in the file. A moved line fails the row.
def locate(tree, row):
    path = os.path.join(tree, row["file"])
    if not os.path.isfile(path):
        return None, "%s no longer exists" % row["file"]
    with open(path) as source:
        lines = source.read().split("\n")
    text = "\n".join(lines)
    count = text.count(row["old"])
    if count == 0:
        return None, "old text no longer found in %s" % row["file"]
    if count > 1:
        return None, "old text found %d times in %s" % (count, row["file"])
    if not row["line"].isdigit() or not 1 <= int(row["line"]) <= len(lines):
        return None, "line %s is not a line of %s" % (row["line"], row["file"])
    index = int(row["line"]) - 1
    if row["old"] not in lines[index]:
        found = next(number for number, line in enumerate(lines, 1) if row["old"] in line)
        return None, "old text is at line %d of %s, not at line %s" % (found, row["file"], row["line"])
    return (path, lines, index), ""


# GUARDED FORMS
# An expression whose old and new texts differ is replaced by (selected ? new : old). Parentheses are
# transparent to expression sizing, so the unselected arm evaluates exactly as the plain line does.
def matching_close(text, start):
    depth = 0
    for position in range(start, len(text)):
        char = text[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth == 0:
                return position
    return -1


def assignment_split(text):
    """Returns the index just past the first assignment operator at bracket depth zero, or -1."""
    depth = 0
    position = 0
    while position < len(text):
        char = text[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "=" and depth == 0:
            following = text[position + 1] if position + 1 < len(text) else ""
            previous = text[position - 1] if position > 0 else ""
            if following == "=":
                position += 2
                continue
            if previous in "!=>":
                position += 1
                continue
            return position + 1
        position += 1
    return -1


def split_assignment(text):
    cut = assignment_split(text)
    if cut < 0 or not text.endswith(";"):
        return None
    return text[:cut], text[cut:-1].strip(), ";"


def split_port(text):
    match = re.match(r"^(\.\w+\s*)\(", text)
    if not match:
        return None
    close = matching_close(text, match.end() - 1)
    if close < 0 or text[close + 1:].strip() not in ("", ","):
        return None
    return text[:match.end()], text[match.end():close].strip(), text[close:]


def split_condition(text):
    match = re.match(r"^((end\s+)?(else\s+)?if\s*)\(", text)
    if not match:
        return None
    close = matching_close(text, match.end() - 1)
    if close < 0:
        return None
    return text[:match.end()], text[match.end():close].strip(), text[close:]


# A declaration's initial value or a parameter is fixed before the selector is read, so such a row is built
# alone, as is a line of a form not listed here.
DECLARATION = re.compile(r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|var|const|"
                         r"static|automatic|\w+_t|\w+::\w+_t)\b")


def guarded(old, new, selected):
    if DECLARATION.match(old):
        return None
    for split in (split_assignment, split_port, split_condition):
        old_parts = split(old)
        new_parts = split(new)
        if old_parts is None or new_parts is None:
            continue
        if old_parts[0] != new_parts[0] or old_parts[2] != new_parts[2] or old_parts[1] == new_parts[1]:
            continue
        space = "" if old_parts[0].endswith(("(", " ")) else " "
        return "%s%s(%s ? (%s) : (%s))%s" % (old_parts[0], space, selected, new_parts[1], old_parts[1],
                                             old_parts[2])
    return None


def copy_rtl(tree, out):
    if os.path.exists(out):
        shutil.rmtree(out)
    os.makedirs(out)
    shutil.copytree(os.path.join(tree, "rtl"), os.path.join(out, "rtl"))


def write_lines(path, lines):
    with open(path, "w") as target:
        target.write("\n".join(lines))


# ONE ROW
def single(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    row = rows.get(args.id)
    if row is None:
        print("not-applicable\trow %s is not in the table" % args.id)
        return 0
    place, reason = locate(args.source, row)
    if place is None:
        print("not-applicable\t%s" % reason)
        return 0
    copy_rtl(args.source, args.out)
    _, lines, index = place
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    write_lines(os.path.join(args.out, row["file"]), lines)
    print("applied\t")
    return 0


# SHARED COPY
# Each row gets a number, and the selector package reads +mutant=<id> once at time zero. Rows that cannot
# share the copy are listed as alone with the reason, and the caller builds them on their own.
def schemata(args):
    excluded = {}
    for item in args.exclude or []:
        row_id, _, reason = item.partition("=")
        excluded[row_id] = reason or "excluded"
    wanted = set(args.ids) if args.ids else None
    copy_rtl(args.source, args.out)
    files = {}
    report = []
    numbers = []
    for row in read_table(args.table):
        if wanted is not None and row["id"] not in wanted:
            continue
        place, reason = locate(args.source, row)
        if place is None:
            report.append((row, "not-applicable", 0, reason))
            continue
        if row["id"] in excluded:
            report.append((row, "alone", 0, excluded[row["id"]]))
            continue
        path, lines, index = place
        if row["file"] not in files:
            files[row["file"]] = lines
        lines = files[row["file"]]
        original = lines[index]
        indent = original[:len(original) - len(original.lstrip())]
        if original.strip() != row["old"]:
            report.append((row, "alone", 0, "old text is not the whole line"))
            continue
        if any(entry[0]["file"] == row["file"] and entry[0]["line"] == row["line"] and entry[1] == "shared"
               for entry in report):
            report.append((row, "alone", 0, "line already guarded for another row"))
            continue
        number = len(numbers) + 1
        text = guarded(row["old"], row["new"], "(%s::%s == %d)" % (PACKAGE, SELECTOR, number))
        if text is None:
            report.append((row, "alone", 0, "no guarded form for this line"))
            continue
        lines[index] = indent + text
        numbers.append((row["id"], number))
        report.append((row, "shared", number, ""))

    for name, lines in files.items():
        write_lines(os.path.join(args.out, name), lines)

    cases = "".join('      "%s": number = %d;\n' % (row_id, number) for row_id, number in numbers)
    package = (
        "// Mutant selector of the shared mutant copy, set once from +mutant=<id>.\n"
        "package %s;\n\n"
        "  function automatic int unsigned selected();\n"
        "    string id;\n"
        "    int unsigned number;\n"
        "    number = 0;\n"
        "    if ($value$plusargs(\"mutant=%%s\", id)) begin\n"
        "      case (id)\n"
        "%s"
        "      default: number = 0;\n"
        "      endcase\n"
        "      if (number != 0) $display(\"mutant: %%s selected\", id);\n"
        "    end\n"
        "    return number;\n"
        "  endfunction\n\n"
        "  int unsigned %s = selected();\n\n"
        "endpackage\n" % (PACKAGE, cases, SELECTOR))
    with open(os.path.join(args.out, "rtl", PACKAGE + ".sv"), "w") as target:
        target.write(package)
    file_list = os.path.join(args.out, "rtl", FILE_LIST)
    with open(file_list) as source:
        listed = source.read()
    with open(file_list, "w") as target:
        target.write("rtl/%s.sv\n%s" % (PACKAGE, listed))

    with open(os.path.join(args.out, "rows.tsv"), "w") as target:
        for row, mode, number, reason in report:
            target.write("%s\t%s\t%d\t%s\t%s\t%s\n" % (row["id"], mode, number, row["file"], row["line"], reason))
    shared = sum(1 for entry in report if entry[1] == "shared")
    print("schemata: %d rows shared, %d alone, %d not applicable" % (
        shared, sum(1 for entry in report if entry[1] == "alone"),
        sum(1 for entry in report if entry[1] == "not-applicable")))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--source", required=True, help="tree whose rtl/ is copied")
    parser.add_argument("--out", required=True, help="folder that receives the mutant rtl/")
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("single", help="apply one row as a plain one-line change")
    one.add_argument("id")
    many = commands.add_parser("schemata", help="apply rows behind the +mutant selector")
    many.add_argument("--exclude", action="append", help="ID=reason, a row to leave for its own build")
    many.add_argument("ids", nargs="*")
    args = parser.parse_args()
    return single(args) if args.command == "single" else schemata(args)


if __name__ == "__main__":
    sys.exit(main())
