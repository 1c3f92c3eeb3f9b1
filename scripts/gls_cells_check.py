#!/usr/bin/env python3
"""Compares generated ASAP7 cell models with the PDK's own Verilog models in Icarus."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

CLOCK = "CLK"


def parse_models(text):
    """Ports and kind of every module of the generated model file."""
    cells = {}
    for match in re.finditer(r"^module (\w+)\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
        name, body = match.group(1), match.group(3)
        inputs = re.findall(r"^\s*input (\w+);", body, re.M)
        outputs = re.findall(r"^\s*output (?:reg )?(\w+);", body, re.M)
        sequential = re.search(r"^\s*always @", body, re.M) is not None
        cells[name] = (inputs, outputs, sequential)
    return cells


def instance(module, label, pins):
    ports = ",\n".join(f"    .{pin}({net})" for pin, net in pins)
    return f"  {module} {label} (\n{ports}\n  );\n"


def cell_block(index, name, inputs, outputs, sequential):
    """Declarations, the two instances and the stimulus of one cell."""
    lines = [f"  // {name}\n", f"  localparam string cell_{index} = \"{name}\";\n", f"  integer errors_{index};\n"]
    for pin in inputs:
        lines.append(f"  reg in_{index}_{pin};\n")
    for pin in outputs:
        lines.append(f"  wire ref_{index}_{pin};\n  wire fn_{index}_{pin};\n")
    pins_in = [(pin, f"in_{index}_{pin}") for pin in inputs]
    lines.append(instance(name, f"u_ref_{index}", pins_in + [(p, f"ref_{index}_{p}") for p in outputs]))
    lines.append(instance(f"{name}__fn", f"u_fn_{index}", pins_in + [(p, f"fn_{index}_{p}") for p in outputs]))

    data = [pin for pin in inputs if not (sequential and pin == CLOCK)]
    width = max(len(data), 1)
    vector = "{" + ", ".join(f"in_{index}_{pin}" for pin in data) + "}" if data else None
    shown = " ".join(f"{pin}=%b" for pin in data)
    show_args = "".join(f"in_{index}_{pin}, " for pin in data)

    def check(where, indent):
        pad = " " * indent
        text = []
        for pin in outputs:
            text.append(
                f"{pad}if (ref_{index}_{pin} !== fn_{index}_{pin}) begin\n"
                f"{pad}  errors_{index} = errors_{index} + 1;\n"
                f"{pad}  if (errors_{index} <= 4)\n"
                f"{pad}    $display(\"gls_cells: %s {pin} differs {where} {shown}, PDK %b, model %b\", cell_{index},\n"
                f"{pad}             {show_args}ref_{index}_{pin}, fn_{index}_{pin});\n"
                f"{pad}end\n")
        return "".join(text)

    lines.append(f"  task automatic run_{index};\n")
    lines.append(f"    errors_{index} = 0;\n")
    if not sequential:
        # COMBINATIONAL: every input combination
        lines.append(f"    for (int code = 0; code < {2 ** len(data)}; code++) begin\n")
        if vector:
            lines.append(f"      {vector} = {width}'(code);\n")
        lines.append("      #1;\n")
        lines.append(check("at", 6))
        lines.append("    end\n")
    else:
        # SEQUENTIAL: from every state a clock pulse stores, every input before and after the next pulse.
        # The state is set by a pulse with the inputs of `prior`, the inputs then change with the clock low
        # (asynchronous pins and latches answer here), and the next pulse takes the inputs of `next`. The
        # inputs and the clock never change in the same step, so that no edge races its data.
        # Two pulses come first without a comparison, because the first edge from X stores in the
        # generated model and leaves the PDK's primitive at X.
        count = 2 ** len(data)
        if vector:
            lines.append(f"    {vector} = '0;\n")
        for clock in "1010":
            lines.append(f"    in_{index}_{CLOCK} = 1'b{clock};\n    #1;\n")
        lines.append(f"    for (int prior = 0; prior < {count}; prior++) begin\n")
        lines.append(f"      for (int hold = 0; hold < {count}; hold++) begin\n")
        lines.append(f"        for (int next = 0; next < {count}; next++) begin\n")
        steps = [("prior", None), ("prior", "1"), ("prior", "0"), ("hold", None),
                 ("next", None), ("next", "1"), ("next", "0")]
        for code, clock in steps:
            if clock is None:
                if vector:
                    lines.append(f"          {vector} = {width}'({code});\n")
                if code == "prior":
                    lines.append(f"          in_{index}_{CLOCK} = 1'b0;\n")
            else:
                lines.append(f"          in_{index}_{CLOCK} = 1'b{clock};\n")
            lines.append("          #1;\n")
            where = f"after {code} with {CLOCK} {'low' if clock != '1' else 'high'}"
            lines.append(check(where, 10))
        lines.append("        end\n      end\n    end\n")
    lines.append("  endtask\n\n")
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--models", required=True, help="generated model file")
    parser.add_argument("--cells", required=True, help="list of the cells the netlist uses")
    parser.add_argument("--pdk", required=True, help="folder of the PDK's cell models")
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    used = [line.strip() for line in Path(args.cells).read_text().splitlines() if line.strip()]
    text = Path(args.models).read_text()
    cells = parse_models(text)
    missing = [name for name in used if name not in cells]
    if missing or not used:
        print(f"gls_cells: no generated model for {' '.join(missing) or 'any cell'}")
        return 1
    pdk_models = sorted(Path(args.pdk).glob("*RVT*.v"))
    if not pdk_models:
        print(f"gls_cells: no RVT cell models in {args.pdk}")
        return 1

    for name in used:
        inputs, outputs, sequential = cells[name]
        if not outputs:
            print(f"gls_cells: {name} has no output in the generated model")
            return 1
        if sequential and CLOCK not in inputs:
            print(f"gls_cells: sequential cell {name} has no {CLOCK} pin")
            return 1

    # The generated models are renamed so that both views of a cell sit in one simulation.
    renamed = re.sub(r"^module (\w+)\(", r"module \1__fn(", text, flags=re.M)
    (work / "cells_fn.v").write_text(renamed)

    bench = ["`timescale 1ns/10ps\n", "module iny_cell_check_tb;\n\n"]
    for index, name in enumerate(used):
        bench.append(cell_block(index, name, *cells[name]))
    bench.append("  initial begin\n")
    for index, name in enumerate(used):
        kind = "sequential" if cells[name][2] else "combinational"
        bench.append(f"    run_{index}();\n")
        bench.append(f"    $display(\"gls_cells: %s {kind} %0s\", cell_{index},"
                     f" errors_{index} == 0 ? \"same\" : \"DIFFERS\");\n")
    bench.append("    $display(\"gls_cells: end\");\n    $finish;\n  end\n\nendmodule\n")
    (work / "cell_check_tb.v").write_text("".join(bench))

    vvp = work / "cell_check.vvp"
    vvp.unlink(missing_ok=True)
    compile_run = subprocess.run(
        ["iverilog", "-g2012", "-s", "iny_cell_check_tb", "-o", str(vvp)] + [str(p) for p in pdk_models]
        + [str(work / "cells_fn.v"), str(work / "cell_check_tb.v")],
        capture_output=True, text=True)
    compile_log = [line for line in (compile_run.stdout + compile_run.stderr).splitlines()
                   if "sorry: ifnone with an edge-sensitive path" not in line]
    if compile_run.returncode != 0 or not vvp.is_file():
        print("\n".join(compile_log[:20]))
        print("gls_cells: Icarus compile of the cell check failed")
        return 1
    run = subprocess.run(["vvp", "-n", str(vvp)], capture_output=True, text=True, timeout=1800)
    (work / "cell_check.log").write_text(run.stdout + run.stderr)

    verdicts = {}
    for line in run.stdout.splitlines():
        match = re.match(r"gls_cells: (\w+) (combinational|sequential) (same|DIFFERS)$", line)
        if match:
            verdicts[match.group(1)] = (match.group(2), match.group(3))
        elif line.startswith("gls_cells: ") and "differs" in line:
            print(line)
    ended = "gls_cells: end" in run.stdout.splitlines()
    differ = sorted(name for name, (_, verdict) in verdicts.items() if verdict != "same")
    unchecked = sorted(set(used) - set(verdicts))
    combinational = sum(1 for kind, _ in verdicts.values() if kind == "combinational")
    sequential = sum(1 for kind, _ in verdicts.values() if kind == "sequential")
    for name in differ:
        print(f"gls_cells: FAIL {name} differs from the PDK model")
    if run.returncode != 0 or not ended or unchecked:
        print(f"gls_cells: the check did not finish (exit status {run.returncode},"
              f" {len(unchecked)} cells without a verdict), see {work / 'cell_check.log'}")
        return 1
    if differ:
        print(f"gls_cells: FAIL {len(differ)} of {len(used)} cell models differ from the PDK models")
        return 1
    print(f"gls_cells: PASS {len(used)} cell models match the PDK models ({combinational} combinational over"
          f" every input combination, {sequential} sequential over every state and input)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
