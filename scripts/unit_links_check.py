#!/usr/bin/env python3
"""Checks syn/unit_links.txt against the unit connections of the RTL and the ports of the unit netlists."""
import re
import sys
from pathlib import Path

DEFAULT_POINT = "50"
REPO = Path(__file__).resolve().parent.parent
UNITS = "iny_d2h_arb iny_wb_alloc iny_axi_in_lanes iny_wb_retire iny_axi_in_wr iny_maint iny_h2d_in iny_ord iny_wb_issue iny_wb_cam iny_wb_entry iny_mshr_bank iny_snp iny_tag_bank iny_data_bank iny_axi_in_rd iny_wb_lines".split()
WRAPPERS = {"iny_axi_in": "rtl/core/iny_axi_in.sv", "iny_wb": "rtl/core/iny_wb.sv", "iny_tag": "rtl/core/iny_tag.sv",
            "iny_data": "rtl/core/iny_data.sv", "iny_mshr": "rtl/core/iny_mshr.sv"}
TOP = "rtl/iny_dcoh.sv"

def strip_comments(t):
    t = re.sub(r"/\*.*?\*/", "", t, flags=re.S)
    return re.sub(r"//[^\n]*", "", t)

def match_paren(t, i):
    depth = 0
    for j in range(i, len(t)):
        if t[j] == "(":
            depth += 1
        elif t[j] == ")":
            depth -= 1
            if depth == 0:
                return j
    raise ValueError

def instances(text):
    out = []
    for m in re.finditer(r"\b(iny_\w+)\s*(#\s*\()?", text):
        mod = m.group(1)
        i = m.end()
        if m.group(2):
            i = match_paren(text, m.end() - 1) + 1
        m2 = re.compile(r"\s*(u_\w+)\s*\(").match(text, i)
        if not m2:
            continue
        end = match_paren(text, m2.end() - 1)
        body = text[m2.end():end]
        conns = {}
        k = 0
        while True:
            m3 = re.compile(r"\.(\w+)\s*\(").search(body, k)
            if not m3:
                break
            e = match_paren(body, m3.end() - 1)
            conns[m3.group(1)] = body[m3.end():e].strip()
            k = e + 1
        out.append((mod, m2.group(1), conns))
    return out

def names(expr):
    expr = re.sub(r"\[[^\[\]]*\]", "", expr)
    expr = re.sub(r"\[[^\[\]]*\]", "", expr)
    return re.findall(r"[A-Za-z_]\w*(?:\.[A-Za-z_]\w*)*", expr)

SKIP = {"port", "bank", "b", "lane", "bit_index", "i"}
def keep(n):
    return not re.fullmatch(r"[A-Z]\w*", n) and n not in SKIP and not n.endswith("_t")
def assigns(text):
    for m in re.finditer(r"\bassign\s+([^=;]+?)\s*=\s*([^;]+);", text):
        rhs = m.group(2).strip()
        alias = re.fullmatch(r"[A-Za-z_][\w.]*(\[[^\]]*\])*(\.\w+)?", rhs) is not None
        yield [n for n in names(m.group(1)) if keep(n)], [n for n in names(rhs) if keep(n)], alias

top = strip_comments((REPO / TOP).read_text())
top_ports = set(re.findall(r"^\s*(?:input|output)\s+[^;,]*?(\w+),?\s*$", top.split(");")[0], re.M))
iface_types = {}
for m in re.finditer(r"^\s*(iny_\w+_if)\s*(?:#\s*\([^;]*?\))?\s+(\w+)\s*\(\s*\)\s*;", top, re.M):
    iface_types[m.group(2)] = m.group(1)
parent = {}
def find(a):
    while parent.setdefault(a, a) != a:
        parent[a] = parent[parent[a]]
        a = parent[a]
    return a
def union(a, b):
    ra, rb = find(a), find(b)
    if ra != rb:
        parent[max(ra, rb)] = min(ra, rb)

def top_link(n):
    head = n.split(".")[0]
    if head in top_ports:
        return "block:" + re.sub(r"^s\d_axi_", "axi_", n)
    if head in iface_types:
        parts = n.split(".")
        return ".".join(parts[:2])
    return "top." + n

unit_map = {}  # (unit, port) -> set(links)
def add(unit, port, link):
    unit_map.setdefault((unit, port), set()).add(link)

# RTL CONNECTIONS
wrapper_conns = {}
for mod, inst, conns in instances(top):
    if mod in WRAPPERS:
        wrapper_conns.setdefault(mod, []).append(conns)
    elif mod in UNITS:
        for port, expr in conns.items():
            if port in ("clk",):
                continue
            ns = names(expr)
            if not ns:
                continue
            add(mod, port, top_link(ns[0]))
glue = []
for lhs, rhs, alias in assigns(top):
    for l in lhs:
        for r in rhs:
            if alias:
                union(top_link(l), top_link(r))
            else:
                glue.append((top_link(r), top_link(l), "top"))

for wmod, path in WRAPPERS.items():
    text = strip_comments((REPO / path).read_text())
    def wlink(n, wmod=wmod):
        head = n.split(".")[0]
        for conns in wrapper_conns[wmod]:
            if head in conns:
                ns = names(conns[head])
                if not ns:
                    return None
                rest = n.split(".")[1:2]
                return top_link(".".join([ns[0]] + rest))
        return wmod + "." + n.split(".")[0]
    # wrapper ports connected at top
    for lhs, rhs, alias in assigns(text):
        for l in lhs:
            for r in rhs:
                a, b = wlink(l), wlink(r)
                if a and b:
                    if alias:
                        union(a, b)
                    else:
                        glue.append((b, a, wmod))
    for mod, inst, conns in instances(text):
        if mod not in UNITS:
            continue
        for port, expr in conns.items():
            if port == "clk":
                continue
            ns = [n for n in names(expr) if keep(n)]
            if not ns:
                continue
            l = wlink(ns[0])
            if l:
                add(mod, port, l)


# PORTS OF THE UNIT NETLISTS
def netlist_ports(path):
    ports = {}
    for match in re.finditer(r"^\s*(input|output)\s+(?:\[\d+:\d+\]\s+)?\\?([\w.]+)\s*;", path.read_text(), re.M):
        ports[match.group(2)] = match.group(1)
    return ports


def link_of(unit, port):
    table = {}
    for (name, unit_port), links in unit_map.items():
        if name == unit:
            table[unit_port] = sorted(find(link) for link in links)[0]
    if port in table:
        return table[port]
    head, _, member = port.partition(".")
    if member and head in table:
        return find(table[head] + "." + member)
    return None


def main():
    if len(sys.argv) != 2:
        print("usage: unit_links_check.py <flow work folder of make pnr, with every unit synthesized>")
        return 1
    netlists = Path(sys.argv[1])
    points = {}
    for number, line in enumerate((REPO / "syn" / "unit_links.txt").read_text().splitlines(), 1):
        if re.match(r"\s*(#|$)", line):
            continue
        fields = line.split()
        if len(fields) != 3:
            print(f"unit_links.txt:{number}: unparsed row")
            return 1
        points[(fields[0], fields[1])] = fields[2]
    errors = []
    links = {}
    for unit in UNITS:
        path = netlists / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
        if not path.is_file():
            print(f"unit_links_check: missing netlist {path}")
            return 1
        for port, direction in netlist_ports(path).items():
            if port in ("clk", "rst_n"):
                continue
            link = link_of(unit, port)
            if link is None:
                errors.append(f"{unit} {port}: no connection found in the RTL")
                continue
            point = points.pop((unit, port), DEFAULT_POINT)
            links.setdefault(link, []).append((unit, port, direction, point))
    for (unit, port), point in points.items():
        errors.append(f"{unit} {port}: table row names no port of the unit netlist")
    for link, ends in sorted(links.items()):
        block = link.startswith("block:")
        for unit, port, direction, point in ends:
            if block != (point == "block"):
                errors.append(f"{unit} {port}: {'block port without' if block else 'link with'} a block row")
        values = sorted({point for _, _, _, point in ends})
        if not block and len(values) > 1:
            errors.append(f"{link}: time points differ: " +
                          ", ".join(f"{unit} {port} {point}" for unit, port, _, point in ends))
    for error in errors:
        print(f"unit_links_check: {error}")
    print(f"unit_links_check: {len(links)} links, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
