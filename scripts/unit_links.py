#!/usr/bin/env python3
"""Writes syn/unit_links.txt from the unit synthesis of make pnr, or with --check checks it against the RTL.

usage: unit_links.py [--check] <flow work folder of make pnr, with every unit synthesized>
"""
import math
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "syn" / "unit_links.txt"
UNITS = """iny_d2h_arb iny_wb_alloc iny_axi_in_lanes iny_wb_retire iny_axi_in_wr iny_maint iny_h2d_in iny_ord iny_wb_issue
iny_wb_cam iny_wb_entry iny_mshr_bank iny_snp iny_tag_bank iny_data_bank iny_axi_in_rd iny_wb_lines""".split()
WRAPPERS = {"iny_axi_in": "rtl/core/iny_axi_in.sv", "iny_wb": "rtl/core/iny_wb.sv", "iny_tag": "rtl/core/iny_tag.sv",
            "iny_data": "rtl/core/iny_data.sv", "iny_mshr": "rtl/core/iny_mshr.sv"}
TOP = "rtl/iny_dcoh.sv"

# SOLVER SETTINGS
MARGIN = 0.10       # share of a port's own delay added on top of it
MARGIN_CAP = 60.0   # ps
PORT_BUFFER = 30.0  # ps of the buffer the layout flow puts on every input and output port
GLUE_SMALL = 60.0   # ps of wrapper logic between two units
GLUE_DATA = 200.0   # ps of the iny_data arbiters
STEP = 0.05         # grid of the time points
DEFAULT_POINT = "50"

SDC = (REPO / "syn" / "unit.sdc").read_text()
PERIOD = float(re.search(r"^set clk_period (\S+)", SDC, re.M).group(1))
UNCERTAINTY = float(re.search(r"^set clk_uncertainty (\S+)", SDC, re.M).group(1))


def fail(message):
    print(f"unit_links: {message}")
    sys.exit(1)


# RTL CONNECTIONS
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def match_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced parentheses")


def instances(text):
    out = []
    for match in re.finditer(r"\b(iny_\w+)\s*(#\s*\()?", text):
        index = match.end()
        if match.group(2):
            index = match_paren(text, match.end() - 1) + 1
        name = re.compile(r"\s*(u_\w+)\s*\(").match(text, index)
        if not name:
            continue
        body = text[name.end():match_paren(text, name.end() - 1)]
        conns = {}
        index = 0
        while port := re.compile(r"\.(\w+)\s*\(").search(body, index):
            end = match_paren(body, port.end() - 1)
            conns[port.group(1)] = body[port.end():end].strip()
            index = end + 1
        out.append((match.group(1), name.group(1), conns))
    return out


def names(expr):
    expr = re.sub(r"\[[^\[\]]*\]", "", expr)
    expr = re.sub(r"\[[^\[\]]*\]", "", expr)
    return re.findall(r"[A-Za-z_]\w*(?:\.[A-Za-z_]\w*)*", expr)


SKIP = {"port", "bank", "b", "lane", "bit_index", "i"}


def keep(name):
    return not re.fullmatch(r"[A-Z]\w*", name) and name not in SKIP and not name.endswith("_t")


def assigns(text):
    for match in re.finditer(r"\bassign\s+([^=;]+?)\s*=\s*([^;]+);", text):
        rhs = match.group(2).strip()
        alias = re.fullmatch(r"[A-Za-z_][\w.]*(\[[^\]]*\])*(\.\w+)?", rhs) is not None
        yield [n for n in names(match.group(1)) if keep(n)], [n for n in names(rhs) if keep(n)], alias


class Links:
    """Unit ports to links, and the wrapper glue between links, from the top and the wrappers."""

    def __init__(self):
        self.parent = {}
        self.ports = {}  # (unit, port) -> links
        self.glue = []   # (from link, to link, wrapper)
        top = strip_comments((REPO / TOP).read_text())
        self.top_ports = set(re.findall(r"^\s*(?:input|output)\s+[^;,]*?(\w+),?\s*$", top.split(");")[0], re.M))
        self.interfaces = set(re.findall(r"^\s*iny_\w+_if\s*(?:#\s*\([^;]*?\))?\s+(\w+)\s*\(\s*\)\s*;", top, re.M))

        wrapper_conns = {}
        for module, _, conns in instances(top):
            if module in WRAPPERS:
                wrapper_conns.setdefault(module, []).append(conns)
            elif module in UNITS:
                for port, expr in conns.items():
                    if port != "clk" and names(expr):
                        self.add(module, port, self.top_link(names(expr)[0]))
        for lhs, rhs, alias in assigns(top):
            for left in lhs:
                for right in rhs:
                    if alias:
                        self.union(self.top_link(left), self.top_link(right))
                    else:
                        self.glue.append((self.top_link(right), self.top_link(left), "top"))

        for wrapper, path in WRAPPERS.items():
            text = strip_comments((REPO / path).read_text())

            def link(name, wrapper=wrapper):
                head = name.split(".")[0]
                for conns in wrapper_conns[wrapper]:
                    if head in conns:
                        outer = names(conns[head])
                        if not outer:
                            return None
                        return self.top_link(".".join([outer[0]] + name.split(".")[1:2]))
                return wrapper + "." + head

            for lhs, rhs, alias in assigns(text):
                for left in lhs:
                    for right in rhs:
                        a, b = link(left), link(right)
                        if a and b:
                            if alias:
                                self.union(a, b)
                            else:
                                self.glue.append((b, a, wrapper))
            for module, _, conns in instances(text):
                if module not in UNITS:
                    continue
                for port, expr in conns.items():
                    inner = [n for n in names(expr) if keep(n)]
                    if port != "clk" and inner and link(inner[0]):
                        self.add(module, port, link(inner[0]))

        self.unit_links = {}
        for (unit, port), links in self.ports.items():
            self.unit_links.setdefault(unit, {})[port] = sorted({self.find(link) for link in links})[0]
        self.glue = sorted({(self.find(a), self.find(b), w) for a, b, w in self.glue if self.find(a) != self.find(b)})

    def top_link(self, name):
        head = name.split(".")[0]
        if head in self.top_ports:
            return "block:" + re.sub(r"^s\d_axi_", "axi_", name)
        if head in self.interfaces:
            return ".".join(name.split(".")[:2])
        return "top." + name

    def add(self, unit, port, link):
        self.ports.setdefault((unit, port), set()).add(link)

    def find(self, a):
        while self.parent.setdefault(a, a) != a:
            self.parent[a] = self.parent[self.parent[a]]
            a = self.parent[a]
        return a

    def union(self, a, b):
        ra, rb = self.find(a), self.find(b)
        if ra != rb:
            self.parent[max(ra, rb)] = min(ra, rb)

    def link_of(self, unit, port):
        table = self.unit_links.get(unit, {})
        if port in table:
            return table[port]
        head, _, member = port.partition(".")
        if member and head in table:
            return table[head] + "." + member
        return None


# PORT FIGURES
def netlist(work, unit):
    path = Path(work) / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
    if not path.is_file():
        fail(f"missing netlist {path}")
    return path


def figures(work):
    """Rows (kind, port, slack or None, other end) per unit, from OpenSTA on the unit netlists."""
    if not os.environ.get("FLOW_HOME"):
        fail("FLOW_HOME not set to the OpenROAD flow")
    flow = subprocess.run(["make", "-s", "-f", os.environ["FLOW_HOME"] + "/Makefile",
                           f"DESIGN_CONFIG={REPO}/syn/unit.mk", f"INY_UNIT={UNITS[0]}", "print-WC_LIB_FILES"],
                          capture_output=True, text=True)
    libs = re.search(r"^WC_LIB_FILES\s*[:=]\s*(.+)$", flow.stdout, re.M)
    if flow.returncode or not libs:
        fail("the flow gave no WC_LIB_FILES")
    rows = {}
    with tempfile.TemporaryDirectory() as scratch:
        for unit in sorted(UNITS):
            out = Path(scratch) / f"{unit}.txt"
            env = dict(os.environ, LIBS=libs.group(1), NETLIST=str(netlist(work, unit)), UNIT=unit, OUT=str(out),
                       PERIOD=f"{PERIOD:g}", UNCERTAINTY=f"{UNCERTAINTY:g}")
            sta = subprocess.run(["sta", "-no_init", "-exit", str(REPO / "syn" / "unit_links.tcl")],
                                 env=env, capture_output=True, text=True)
            if sta.returncode or not out.is_file() or re.search(r"^Error", sta.stdout + sta.stderr, re.M):
                fail(f"OpenSTA failed on {unit}:\n{sta.stdout[-2000:]}{sta.stderr[-2000:]}")
            rows[unit] = []
            for line in out.read_text().splitlines():
                kind, port, _, slack, other = line.split()
                rows[unit].append((kind, port, None if slack == "none" else float(slack), other))
            print(f"unit_links: {unit} {len(rows[unit])} figures")
    return rows


# TIME POINTS
def longest(nodes, cons, forward=True):
    """Earliest (forward) or latest time of every node under t_b - t_a >= c, None on a positive cycle."""
    dist = {n: float("-inf") if forward else float("inf") for n in nodes}
    dist["0"] = 0.0
    for _ in range(len(nodes) + 1):
        changed = False
        for a, b, c, _ in cons:
            if forward and dist[a] + c > dist[b] + 1e-6:
                dist[b] = dist[a] + c
                changed = True
            elif not forward and dist[b] - c < dist[a] - 1e-6:
                dist[a] = dist[b] - c
                changed = True
        if not changed:
            return dist
    return None


def positive_cycle(nodes, cons):
    dist = {n: float("-inf") for n in nodes}
    dist["0"] = 0.0
    pred = {}
    for _ in range(len(nodes) + 1):
        last = None
        for a, b, c, why in cons:
            if dist[a] + c > dist[b] + 1e-6:
                dist[b] = dist[a] + c
                pred[b] = (a, why)
                last = b
    for _ in range(len(nodes)):
        last = pred[last][0]
    chain, node = [], last
    while True:
        node, why = pred[node]
        chain.append(why)
        if node == last:
            return chain[::-1]


PATH = re.compile(r" (in2reg|reg2out|in2out) \d+$")


def solve(links, rows):
    """Time points in ps per link, and the tightest path of each link."""
    cons = []  # (a, b, c, why): t_b - t_a >= c, node "0" is time zero
    ports = {}
    usable = PERIOD - UNCERTAINTY
    for unit, unit_rows in rows.items():
        for kind, port, slack, other in unit_rows:
            if port == "clk" or slack is None:
                continue
            delay = usable - slack
            margin = min(MARGIN * delay, MARGIN_CAP)
            link = links.link_of(unit, port)
            if link is None:
                fail(f"{unit} {port}: no connection found in the RTL")
            if kind == "in2reg":
                ports.setdefault(link, set()).add("in")
                cons.append((link, "0", -(slack - margin - PORT_BUFFER), f"{unit} {port} in2reg {delay:.0f}"))
            elif kind == "reg2out":
                ports.setdefault(link, set()).add("out")
                cons.append(("0", link, PERIOD - slack + margin + PORT_BUFFER, f"{unit} {port} reg2out {delay:.0f}"))
            else:
                ports.setdefault(link, set()).add("in")
                ports.setdefault(links.link_of(unit, other), set()).add("out")
                cons.append((link, links.link_of(unit, other), PERIOD - slack + margin + 2 * PORT_BUFFER,
                             f"{unit} {port}->{other} in2out {delay:.0f}"))
    for a, b, wrapper in links.glue:
        cons.append((a, b, GLUE_DATA if wrapper == "iny_data" else GLUE_SMALL, f"glue {wrapper}"))

    # iny_data arbiters, written as logic rather than assigns
    data = "iny_data."
    for source in ("bank_wbuf_req", "bank_wbuf_port"):
        for sink in (data + "bank_wbuf_gnt", "wbuf.rd_valid", "wbuf.rd_idx", "wbuf.rd_release"):
            cons.append((data + source, sink, GLUE_DATA, "glue iny_data wbuf arb"))
    cons.append((data + "bank_wbuf_idx", "wbuf.rd_idx", GLUE_SMALL, "glue iny_data wbuf idx"))
    for source in ("bank_free_req", "bank_free_port"):
        for sink in (data + "bank_free_gnt", "wbuf.free_valid", "wbuf.free_idx"):
            cons.append((data + source, sink, GLUE_DATA, "glue iny_data free arb"))
    cons.append((data + "bank_free_idx", "wbuf.free_idx", GLUE_SMALL, "glue iny_data free idx"))
    for source in ("bank_port_valid", "bank_out_port", "bank_wt_valid", "bank_snp_valid"):
        cons.append((data + source, data + "bank_out_pop", GLUE_DATA, "glue iny_data return arb"))
    for source in ("bank_inject_ready", "bank_inject_addr"):
        cons.append((data + source, data + "inject_grant", GLUE_DATA, "glue iny_data inject"))

    # block ports sit at the fixed block delay
    for link, directions in ports.items():
        if link.startswith("block:"):
            point = (0.40 if "in" in directions else 0.60) * PERIOD
            cons += [("0", link, point, "block"), (link, "0", -point, "block")]
    nodes = sorted({"0"} | {a for a, _, _, _ in cons} | {b for _, b, _, _ in cons})
    for node in nodes[1:]:
        cons += [("0", node, 0.0, "range"), (node, "0", -PERIOD, "range")]

    # Paths that cannot fit in one cycle are dropped one at a time, the longest of each positive cycle first.
    # iny_tag_bank and iny_maint go first, as the units with the slack to rework their ports.
    dropped = []
    while longest(nodes, cons) is None:
        paths = [why for why in positive_cycle(nodes, cons) if PATH.search(why)]
        worst = max(paths, key=lambda why: (why.split()[0] in ("iny_tag_bank", "iny_maint"), float(why.split()[-1])))
        print(f"unit_links: dropped {worst}")
        dropped += [x for x in cons if x[3] == worst]
        cons = [x for x in cons if x[3] != worst]

    # Fix the tightest node first, at the grid point nearest the middle of the cycle. A link whose receiver
    # was dropped takes instead the earliest point its senders allow, rounded up to a whole percent, which
    # leaves the failing receiver the most time.
    failing = {}
    for link, _, _, why in dropped:
        if re.search(r" in2reg \d+$", why) and link not in failing:
            failing[link] = why
    fixed = list(cons)
    points = {"0": 0.0}
    while len(points) < len(nodes):
        early, late = longest(nodes, fixed), longest(nodes, fixed, forward=False)
        node = min((n for n in nodes if n not in points), key=lambda n: (late[n] - early[n], n))
        if node in failing:
            points[node] = math.ceil(100 * early[node] / PERIOD - 1e-6) * PERIOD / 100
            if points[node] > late[node] + 1e-6:
                fail(f"{node}: the earliest whole percent {100 * points[node] / PERIOD:g} is past the latest "
                     f"point its other ends allow, {100 * late[node] / PERIOD:.1f}")
        else:
            grid = [k * (STEP * PERIOD) for k in range(round(1 / STEP) + 1)]
            grid = [t for t in grid if early[node] - 1e-6 <= t <= late[node] + 1e-6]
            middle = 0.5 * PERIOD
            points[node] = (min(grid, key=lambda t: abs(t - middle)) if grid
                            else min(max(middle, early[node]), late[node]))
        fixed += [("0", node, points[node], "fix"), (node, "0", -points[node], "fix")]

    tightest = {}
    for a, b, c, why in cons:
        if PATH.search(why):
            slack = round(points[b] - points[a] - c)
            for node in (a, b):
                if node != "0":
                    tightest[node] = min(tightest.get(node, (slack, why)), (slack, why))
    for link, why in failing.items():
        senders = [(points[a] + c, other) for a, b, c, other in cons if b == link and PATH.search(other)]
        tightest[link] = (0, (max(senders)[1] if senders else None, why))
    return {n: round(100 * points[n] / PERIOD, 1) for n in nodes[1:]}, {n: why for n, (_, why) in tightest.items()}


# TABLE
def reason(why):
    if isinstance(why, tuple):
        sender, receiver = why
        unit, port, _, delay = receiver.split()
        if sender is None:
            return f"{unit} needs {delay} ps from {port} to its registers, so {unit} fails on this link"
        return f"{reason(sender)}, and {unit} {delay} ps from {port} to its registers, so {unit} fails on this link"
    if match := re.match(r"(\S+) (\S+)->(\S+) in2out (\d+)", why):
        return f"{match[1]} passes {match[2]} to {match[3]} in {match[4]} ps"
    if match := re.match(r"(\S+) (\S+) in2reg (\d+)", why):
        return f"{match[1]} needs {match[3]} ps from {match[2]} to its registers"
    if match := re.match(r"(\S+) (\S+) reg2out (\d+)", why):
        return f"{match[1]} needs {match[3]} ps from its registers to {match[2]}"
    return why


def write_table(links, rows):
    points, tightest = solve(links, rows)
    ports = {}
    for unit, unit_rows in rows.items():
        seen = set()
        for kind, port, _, _ in unit_rows:
            if kind in ("in2reg", "reg2out") and port not in seen | {"clk", "rst_n"}:
                seen.add(port)
                ports.setdefault(links.link_of(unit, port), []).append((unit, port))
    out = ["# Generated by scripts/unit_links.py from the unit synthesis of make pnr, not edited by hand",
           "# unit             port                         time point (% of the period) or block", ""]
    for link in sorted(points, key=lambda l: (l.split(".")[0], l)):
        if link.startswith("block:") or points[link] == 50.0 or link not in ports:
            continue
        why = reason(tightest[link]) if link in tightest else "glue of the wrapper between its units"
        out.append(f"# {link}: {why}")
        out += [f"{unit:<18} {port:<28} {points[link]:g}" for unit, port in sorted(ports[link])]
        out.append("")
    out.append("# Block ports")
    blocks = sorted(end for link, ends in ports.items() if link and link.startswith("block:") for end in ends)
    out += [f"{unit:<18} {port:<28} block" for unit, port in blocks]
    TABLE.write_text("\n".join(out) + "\n")
    print(f"unit_links: wrote {TABLE.relative_to(REPO)}, {len(out)} lines")


# CHECK
def netlist_ports(path):
    ports = {}
    for match in re.finditer(r"^\s*(input|output)\s+(?:\[\d+:\d+\]\s+)?\\?([\w.]+)\s*;", path.read_text(), re.M):
        ports[match.group(2)] = match.group(1)
    return ports


def check(links, work):
    points = {}
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if re.match(r"\s*(#|$)", line):
            continue
        fields = line.split()
        if len(fields) != 3:
            fail(f"unit_links.txt:{number}: unparsed row")
        points[(fields[0], fields[1])] = fields[2]
    errors = []
    ends = {}
    for unit in UNITS:
        for port, direction in netlist_ports(netlist(work, unit)).items():
            if port in ("clk", "rst_n"):
                continue
            link = links.link_of(unit, port)
            if link is None:
                errors.append(f"{unit} {port}: no connection found in the RTL")
                continue
            point = points.pop((unit, port), DEFAULT_POINT)
            ends.setdefault(links.find(link), []).append((unit, port, point))
    for unit, port in points:
        errors.append(f"{unit} {port}: table row names no port of the unit netlist")
    for link, link_ends in sorted(ends.items()):
        block = link.startswith("block:")
        for unit, port, point in link_ends:
            if block != (point == "block"):
                errors.append(f"{unit} {port}: {'block port without' if block else 'link with'} a block row")
        if not block and len({point for _, _, point in link_ends}) > 1:
            errors.append(f"{link}: time points differ: " +
                          ", ".join(f"{unit} {port} {point}" for unit, port, point in link_ends))
    for error in errors:
        print(f"unit_links: {error}")
    print(f"unit_links: {len(ends)} links, {len(errors)} errors")
    return 1 if errors else 0


def main():
    args = sys.argv[1:]
    mode_check = args[:1] == ["--check"]
    if len(args) != 1 + mode_check:
        print(__doc__.strip().splitlines()[-1])
        return 1
    links = Links()
    if mode_check:
        return check(links, args[-1])
    write_table(links, figures(args[-1]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
