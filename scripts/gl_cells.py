#!/usr/bin/env python3
"""Netlist rewrite for Verilator and cell check against the liberty.

usage: gl_cells.py NETLIST OUT LIBERTY...
       gl_cells.py --bench NETLIST OUT MODELS_DIR LIBERTY...
"""

import glob
import gzip
import re
import sys

CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
PIN_RE = re.compile(r"^\s*pin\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
DIR_RE = re.compile(r"^\s*direction\s*:\s*(\w+)")
FUNC_RE = re.compile(r"^\s*function\s*:\s*\"([^\"]*)\"")
INST_RE = re.compile(r"^  ([A-Za-z0-9_]+_ASAP7_75t_R) (.+) \($")
CONN_RE = re.compile(r"^    \.([A-Za-z0-9_]+)\((.*)\),?$")

# flops with their clock, data and output pins
FLOPS = {"DFFHQx4_ASAP7_75t_R": ("CLK", "D", "Q")}


def read_liberty(paths):
    """Output functions per cell, as Verilog expressions over pin names."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = direction = None
        with opener(path, "rt") as lib:
            for line in lib:
                match = CELL_RE.match(line)
                if match:
                    cell = match.group(1)
                    cells.setdefault(cell, {})
                    pin = None
                    continue
                match = PIN_RE.match(line)
                if match:
                    pin, direction = match.group(1), None
                    continue
                match = DIR_RE.match(line)
                if match and pin:
                    direction = match.group(1)
                    continue
                match = FUNC_RE.match(line)
                if match and pin and direction == "output":
                    func = match.group(1).replace("!", "~").replace("*", "&").replace("+", "|")
                    cells[cell][pin] = func
    return cells


def substitute(func, conns):
    def pin_value(match):
        name = match.group(0)
        if name not in conns:
            raise KeyError(name)
        return "(" + conns[name] + ")"

    func = func.strip()
    if func in ("0", "1"):
        return "1'b" + func
    return re.sub(r"\b[A-Za-z_][A-Za-z0-9_]*\b", pin_value, func)


def emit(out, cells, kind, name, conns):
    if kind in FLOPS:
        clock, data, q = FLOPS[kind]
        if conns.get(q):
            out.write(f"  always @(posedge {conns[clock]}) {conns[q]} <= {conns[data]};\n")
        return
    if kind not in cells or not cells[kind]:
        raise SystemExit(f"gl_cells: no liberty function for {kind} ({name})")
    for pin, func in cells[kind].items():
        if conns.get(pin):
            out.write(f"  assign {conns[pin]} = {substitute(func, conns)};\n")


def model_pins(models, kind):
    match = re.search(r"module " + kind + r"\s*\(([^)]*)\);(.*?)endmodule", models, re.S)
    if not match:
        raise SystemExit(f"gl_cells: no Verilog model for {kind}")
    pins = {"input": [], "output": []}
    for direction, names in re.findall(r"^\s*(input|output)\s+([^;]+);", match.group(2), re.M):
        pins[direction].extend(name.strip() for name in names.split(","))
    return pins["input"], pins["output"]


def write_bench(netlist, out_path, models_dir, liberty):
    cells = read_liberty(liberty)
    used = sorted(used_cells(netlist))
    models = ""
    for path in sorted(glob.glob(models_dir + "/asap7sc7p5t_*.v")):
        if "_SEQ_" not in path:
            models += open(path).read()
    decls, checks = [], []
    for index, kind in enumerate(used):
        inputs, outputs = model_pins(models, kind)
        if set(outputs) != set(cells.get(kind, {})):
            raise SystemExit(f"gl_cells: outputs of {kind} differ between model and liberty")
        width = max(len(inputs), 1)
        decls.append(f"  reg [{width - 1}:0] in{index};")
        conns = [f".{pin}(in{index}[{bit}])" for bit, pin in enumerate(inputs)]
        for pin in outputs:
            decls.append(f"  wire model{index}_{pin};")
            conns.append(f".{pin}(model{index}_{pin})")
        decls.append(f"  {kind} u_cell{index} ({', '.join(conns)});")
        bits = {pin: f"in{index}[{bit}]" for bit, pin in enumerate(inputs)}
        compare = []
        for pin in outputs:
            decls.append(f"  wire func{index}_{pin} = {substitute(cells[kind][pin], bits)};")
            compare.append(f"if (model{index}_{pin} !== func{index}_{pin}) begin"
                           f" errors += 1; $display(\"mismatch {kind} {pin} %b\", in{index}); end")
        checks.append(f"    for (int v = 0; v < {1 << len(inputs)}; v++) begin"
                      f" in{index} = v; #1; {' '.join(compare)} end")
    with open(out_path, "w") as out:
        out.write("`timescale 1ns / 10ps\nmodule tb_gl_cells;\n  int errors = 0;\n")
        out.write("\n".join(decls) + "\n  initial begin\n" + "\n".join(checks) + "\n")
        out.write(f'    if (errors == 0) $display("gl-cells: pass, {len(used)} cell types");\n')
        out.write('    else $display("gl-cells: %0d mismatches", errors);\n')
        out.write("    $finish;\n  end\nendmodule\n")


def used_cells(netlist):
    used = set()
    with open(netlist) as text:
        for line in text:
            match = INST_RE.match(line)
            if match and not match.group(1).startswith("DFF"):
                used.add(match.group(1))
    return used


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--bench":
        if len(sys.argv) < 6:
            raise SystemExit(__doc__)
        write_bench(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5:])
        return
    if len(sys.argv) < 4:
        raise SystemExit(__doc__)
    cells = read_liberty(sys.argv[3:])
    rewritten = 0
    with open(sys.argv[1]) as netlist, open(sys.argv[2], "w") as out:
        inst = None
        for line in netlist:
            # attributes only cost parse time
            if line.lstrip().startswith("(*") and line.rstrip().endswith("*)"):
                continue
            if inst is None:
                match = INST_RE.match(line)
                if match and (match.group(1) in FLOPS or not match.group(1).startswith("DFF")):
                    inst = (match.group(1), match.group(2), {})
                else:
                    out.write(line)
                continue
            if line.startswith("  );"):
                kind, name, conns = inst
                emit(out, cells, kind, name, conns)
                rewritten += 1
                inst = None
                continue
            match = CONN_RE.match(line)
            if not match:
                raise SystemExit(f"gl_cells: cannot read pin line {line!r} of {inst[1]}")
            value = match.group(2).strip()
            inst[2][match.group(1)] = value + " " if value else ""
    print(f"gl_cells: {rewritten} cells rewritten")


if __name__ == "__main__":
    main()
