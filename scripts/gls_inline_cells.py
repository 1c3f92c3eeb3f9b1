#!/usr/bin/env python3
"""Rewrites a netlist with every ASAP7 cell instance replaced by the function of its generated model."""
import argparse
import re
import sys
from pathlib import Path

IDENT = re.compile(r"(?<!['\w\\])([A-Za-z_]\w*)")


class Unsupported(Exception):
    pass


# CELL FUNCTIONS
def functions(text):
    """Output expressions over the input pins, and the clock of a flop, from each generated model."""
    cells = {}
    for match in re.finditer(r"^module (\w+)\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
        name, body = match.group(1), match.group(3)
        inputs = re.findall(r"^\s*input (\w+);", body, re.M)
        outputs = re.findall(r"^\s*output (\w+);", body, re.M)
        assigns = dict(re.findall(r"^\s*assign (\w+) = (.*?);$", body, re.M))
        flops = re.findall(r"^\s*always @\(posedge (\w+)\)\s*\n\s*(\w+) <= (\w+);$", body, re.M)
        always_count = len(re.findall(r"^\s*always", body, re.M))
        cells[name] = (inputs, outputs, assigns, flops, always_count)
    return cells


def expand(signal, assigns, inputs, depth=0):
    if signal in inputs:
        return "{" + signal + "}"
    if signal not in assigns or depth > 64:
        raise Unsupported(f"no driver for {signal}")
    expr = assigns[signal]

    def replace(match):
        if match.group(1) in inputs:
            return "{" + match.group(1) + "}"
        return "(" + expand(match.group(1), assigns, inputs, depth + 1) + ")"

    return IDENT.sub(replace, expr)


def template(name, cell):
    """(kind, clock pin, {output: expression}) of one cell."""
    inputs, outputs, assigns, flops, always_count = cell
    if always_count == 0:
        return "comb", None, {out: expand(out, assigns, inputs) for out in outputs}
    if always_count != len(flops) or len(flops) != 1 or len(outputs) != 1:
        raise Unsupported(f"{name} is not a flop with one clock and one output")
    clock, target, source = flops[0]
    if target != outputs[0] or clock not in inputs:
        raise Unsupported(f"{name} has an unexpected flop")
    data_inputs = [pin for pin in inputs if pin != clock]
    return "flop", clock, {target: expand(source, assigns, data_inputs)}


def fill(expr, nets):
    def net(match):
        text = nets[match.group(1)]
        return text if re.fullmatch(r"\w+", text) else "(" + text + ")"

    return re.sub(r"\{(\w+)\}", net, expr)


# NETLIST
def pins_of(text):
    """Pin connections of one instance, with escaped identifiers kept whole."""
    pins = {}
    index = 0
    while True:
        start = text.find(".", index)
        if start < 0:
            return pins
        paren = text.index("(", start)
        pin = text[start + 1:paren].strip()
        depth, cursor = 1, paren + 1
        while depth:
            char = text[cursor]
            if char == "\\":
                while not text[cursor].isspace():
                    cursor += 1
            elif char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            cursor += 1
        # An escaped identifier ends at white space, which is kept.
        net = text[paren + 1:cursor - 1].strip()
        pins[pin] = net + " " if "\\" in net else net
        index = cursor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--models", required=True, help="generated cell models")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True, help="rewritten netlist")
    parser.add_argument("--expr-models", required=True, help="cell models written from the same expressions")
    args = parser.parse_args()

    cells = functions(Path(args.models).read_text())
    templates = {}
    try:
        for name, cell in cells.items():
            templates[name] = template(name, cell)
    except Unsupported as error:
        print(f"gls_inline_cells: {error}")
        return 1

    # The check compares these modules with the PDK, so that the expressions the netlist takes are
    # the ones checked.
    models = []
    for name, (kind, clock, outputs) in templates.items():
        inputs = cells[name][0]
        ports = ", ".join(inputs + list(outputs))
        models.append(f"module {name}({ports});\n")
        models += [f"  input {pin};\n" for pin in inputs]
        for pin, expr in outputs.items():
            body = fill(expr, {p: p for p in inputs})
            if kind == "comb":
                models.append(f"  output {pin};\n  assign {pin} = {body};\n")
            else:
                models.append(f"  output reg {pin};\n  always @(posedge {clock}) {pin} <= {body};\n")
        models.append("endmodule\n\n")
    Path(args.expr_models).write_text("".join(models))

    # Instances become assignments and flops in place. Every other line is copied.
    source = Path(args.netlist).read_text()
    instance = re.compile(r"^  (\w+_ASAP7_75t_R) (\S+|\\\S+ ) \((.*?)\);\n", re.S | re.M)
    out = []
    position = 0
    replaced = 0
    flops = 0
    for match in instance.finditer(source):
        name = match.group(1)
        if name not in templates:
            print(f"gls_inline_cells: no model for {name}")
            return 1
        kind, clock, outputs = templates[name]
        nets = pins_of(match.group(3))
        missing = [pin for pin in cells[name][0] if not nets.get(pin)]
        if missing:
            print(f"gls_inline_cells: {match.group(2).strip()} ({name}) has no net on {' '.join(missing)}")
            return 1
        out.append(source[position:match.start()])
        for pin, expr in outputs.items():
            target = nets.get(pin, "")
            if not target:
                continue
            if kind == "comb":
                out.append(f"  assign {target} = {fill(expr, nets)};\n")
            else:
                flops += 1
                out.append(f"  reg iny_gls_q{flops};\n")
                out.append(f"  always @(posedge {nets[clock]}) iny_gls_q{flops} <= {fill(expr, nets)};\n")
                out.append(f"  assign {target} = iny_gls_q{flops};\n")
        replaced += 1
        position = match.end()
    out.append(source[position:])
    text = "".join(out)
    left = len(re.findall(r"^\s+\w+_ASAP7_75t_R ", text, re.M))
    counted = len(re.findall(r"^\s+\w+_ASAP7_75t_R ", source, re.M))
    if left or replaced != counted:
        print(f"gls_inline_cells: {replaced} of {counted} cell instances replaced, {left} left")
        return 1
    Path(args.out).write_text(text)
    print(f"gls_inline_cells: {replaced} cell instances replaced by their functions ({flops} flops)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
