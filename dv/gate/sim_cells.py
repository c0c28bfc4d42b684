#!/usr/bin/env python3
"""Writes an Icarus simulation library from the ASAP7 RVT cell models of the platform."""
import glob
import itertools
import os
import re
import subprocess
import sys
import tempfile

# The cell files repeat the same UDPs, so every primitive and module is kept once. Timing checks and
# the gates that only feed them are dropped, and the delayed nets become the pins themselves. Flop
# outputs get 10 ps, so that a flop behind a clock gate, whose edge comes a few delta cycles late,
# still samples the values from before the edge.
CLOCK_TO_Q = "0.01"

# With --fast-flops the plain and async set/reset flops become always blocks. Their UDPs evaluate on
# every clock and data change, which makes a 750k-cell netlist run about 2.5 times slower. Scan flops
# and latches keep their UDPs.
FAST_FLOP = re.compile(r"^DFF(H|L)(QN?)x\d+_ASAP7_75t_R$")
FAST_ASYNC = "DFFASRHQNx1_ASAP7_75t_R"

# With +random_init the fast flops start from 0 or 1 instead of X, drawn with $urandom from Icarus's
# fixed default seed in elaboration order, so every run of one compiled netlist starts alike.
RANDOM_START = "\tinitial if ($test$plusargs(\"random_init\")) %s = $urandom;\n\n"

# With --table-cells every combinational cell of more than one gate becomes one continuous assignment
# per output, written from the cell name (AO221, OAI21, XNOR2, MAJ, ...), or a UDP whose table is the
# cell's own 0/1/X function where the name gives no formula. The platform models build a cell from up
# to ten gate primitives and named internal nets, which Icarus evaluates and stores one by one, and
# Icarus evaluates a UDP through a slow generic path, so the formula comes first.
GATE = re.compile(r"^\s*(and|or|not|buf) \(([^)]*)\);", re.M)
X = 2

BLOCK = re.compile(r"^\s*(module|primitive)\s+(\w+)(.*?)^\s*end\1\b", re.S | re.M)
SPECIFY = re.compile(r"^\s*specify\b.*?^\s*endspecify\b[^\n]*\n", re.S | re.M)
TIMING = re.compile(r"^\s*// Timing\n.*?(^\s*endmodule)", re.S | re.M)
DELAYED = re.compile(r"\bdelayed_(\w+)")


def fast_flop(name):
    match = FAST_FLOP.match(name)
    if match:
        edge = "posedge" if match.group(1) == "H" else "negedge"
        out, value = match.group(2), "~D" if match.group(2) == "QN" else "D"
        return ("module %s (%s, D, CLK);\n\toutput reg %s;\n\tinput D, CLK;\n\n%s"
                "\talways @(%s CLK) %s <= #%s %s;\nendmodule"
                % (name, out, out, RANDOM_START % out, edge, out, CLOCK_TO_Q, value))
    if name == FAST_ASYNC:
        return ("module %s (QN, D, RESETN, SETN, CLK);\n\toutput reg QN;\n\tinput D, RESETN, SETN, CLK;\n\n%s"
                "\talways @(posedge CLK or negedge RESETN or negedge SETN)\n"
                "\t\tif (!SETN) QN <= #%s 1'b0;\n\t\telse if (!RESETN) QN <= #%s 1'b1;\n"
                "\t\telse QN <= #%s ~D;\nendmodule"
                % (name, RANDOM_START % "QN", CLOCK_TO_Q, CLOCK_TO_Q, CLOCK_TO_Q))
    return None


def ternary(gate, values):
    if gate == "and":
        return 0 if 0 in values else 1 if all(v == 1 for v in values) else X
    if gate == "or":
        return 1 if 1 in values else 0 if all(v == 0 for v in values) else X
    if gate == "not":
        return X if values[0] == X else 1 - values[0]
    return values[0]


def cell_function(text):
    """Returns the outputs, inputs and gates of a combinational cell, or None for any other cell."""
    if re.search(r"\b(reg|always|altos_\w+)\b", text):
        return None
    header = re.match(r"module \w+\s*\(([^)]*)\);(.*)endmodule", text, re.S)
    if not header:
        return None
    ports = [p.strip() for p in header.group(1).split(",")]
    outputs = [p for p in ports if re.search(r"^\s*output\b[^;]*\b%s\b" % p, text, re.M)]
    inputs = [p for p in ports if p not in outputs]
    gates = []
    for line in header.group(2).splitlines():
        line = line.strip()
        if not line or re.match(r"(//|wire |input |output )", line):
            continue
        match = GATE.match(line)
        if not match:
            return None
        pins = [p.strip() for p in match.group(2).split(",")]
        gates.append((match.group(1), pins[0], pins[1:]))
    if not inputs or not gates:
        return None
    return outputs, inputs, gates


def in_order(inputs, gates):
    known = set(inputs) | {"1'b0", "1'b1"}
    ordered, pending = [], list(gates)
    while pending:
        ready = [g for g in pending if all(p in known for p in g[2])]
        if not ready:
            sys.exit("sim_cells: combinational loop or undriven net in a cell")
        ordered += ready
        known |= {g[1] for g in ready}
        pending = [g for g in pending if g not in ready]
    return ordered


def truth_table(inputs, gates, output):
    ordered = in_order(inputs, gates)
    values = {}
    for vector in itertools.product((0, 1, X), repeat=len(inputs)):
        nets = dict(zip(inputs, vector))
        nets["1'b0"], nets["1'b1"] = 0, 1
        for gate, out, pins in ordered:
            nets[out] = ternary(gate, [nets[p] for p in pins])
        values[vector] = nets[output]
    return values


def table_rows(inputs, gates, output):
    """Rows of the UDP table: the input cubes, with ? for X, that are as wide as the cell allows."""
    values = truth_table(inputs, gates, output)
    rows = []
    for vector, value in values.items():
        if value == X:
            continue
        # the gate model is monotone in X, so a defined value holds for every refinement of the vector
        for index, bit in enumerate(vector):
            if bit == X:
                for refined in (0, 1):
                    if values[vector[:index] + (refined,) + vector[index + 1:]] != value:
                        sys.exit("sim_cells: %s is not monotone in X" % output)
        widest = all(values[vector[:i] + (X,) + vector[i + 1:]] == X for i, b in enumerate(vector) if b != X)
        if widest:
            rows.append(" ".join("?" if b == X else str(b) for b in vector) + " : %d;" % value)
    return rows


def formula(name, inputs):
    """Boolean formula of a cell from its name, or None. The pins of one group share their first letter."""
    base = re.match(r"([A-Z0-9]+?)(x\d+|xp\d+)", name)
    if not base:
        return None
    base = base.group(1)
    if base in ("XOR2", "XNOR2") and inputs == ["A", "B"]:
        return ("~" if base == "XNOR2" else "") + "(A ^ B)"
    if base in ("MAJ", "MAJI") and inputs == ["A", "B", "C"]:
        return ("~" if base == "MAJI" else "") + "((A & B) | (A & C) | (B & C))"
    match = re.match(r"(NAND|NOR|AND|OR)(\d)$", base)
    if match and len(inputs) == int(match.group(2)):
        operator = " & " if "AND" in match.group(1) else " | "
        return ("~" if match.group(1)[0] == "N" else "") + "(" + operator.join(inputs) + ")"
    match = re.match(r"(AO|OA)(I?)(\d+)$", base)
    if not match:
        return None
    groups = []
    for pin in inputs:
        if groups and groups[-1][0][0] == pin[0]:
            groups[-1].append(pin)
        else:
            groups.append([pin])
    if [len(g) for g in groups] != [int(d) for d in match.group(3)]:
        return None
    inner, outer = (" & ", " | ") if match.group(1) == "AO" else (" | ", " & ")
    terms = [g[0] if len(g) == 1 else "(" + inner.join(g) + ")" for g in groups]
    return ("~" if match.group(2) else "") + "(" + outer.join(terms) + ")"


def formula_cell(name, text):
    function = cell_function(text)
    if not function:
        return None
    outputs, inputs, gates = function
    expression = formula(name, inputs)
    if len(gates) == 1 or len(outputs) != 1 or not expression:
        return None
    return "module %s (%s);\n\toutput %s;\n\tinput %s;\n\n\tassign %s = %s;\nendmodule" % (
        name, ", ".join(outputs + inputs), outputs[0], ", ".join(inputs), outputs[0], expression)


def table_cell(name, text):
    function = cell_function(text)
    if not function:
        return None
    outputs, inputs, gates = function
    if len(gates) == 1:
        return None
    primitives, instances = [], []
    for output in outputs:
        udp = "%s_%s_table" % (name, output)
        primitives.append("primitive %s (%s, %s);\n\toutput %s;\n\tinput %s;\n\ttable\n%s\n\tendtable\nendprimitive"
                          % (udp, output, ", ".join(inputs), output, ", ".join(inputs),
                             "\n".join("\t\t" + row for row in table_rows(inputs, gates, output))))
        instances.append("\t%s (%s, %s);" % (udp, output, ", ".join(inputs)))
    module = "module %s (%s);\n\toutput %s;\n\tinput %s;\n\n%s\nendmodule" % (
        name, ", ".join(outputs + inputs), ", ".join(outputs), ", ".join(inputs), "\n".join(instances))
    return "\n\n".join(primitives + [module])


def check_cells(original, converted):
    """Compares every converted cell with its platform model in Icarus on all 0/1/X/Z input vectors and
    returns the number of vectors and the cells that differ."""
    cells = [(name, cell_function(text)) for name, text in original.items() if name in converted]
    lines = ["`timescale 1ns/10ps", "module check;", "  integer failures = 0;", "  integer vectors = 0;"]
    body = []
    for index, (name, (outputs, inputs, _)) in enumerate(cells):
        width = len(inputs)
        lines.append("  reg [%d:0] in%d;" % (2 * width - 1, index))
        lines.append("  wire [%d:0] ref%d, new%d;" % (len(outputs) - 1, index, index))
        pins = ["(in%d[%d] ? (in%d[%d] ? 1'bz : 1'bx) : in%d[%d])" % (index, 2 * i + 1, index, 2 * i, index, 2 * i)
                for i in range(width)]
        for tag in ("ref", "new"):
            lines.append("  wire [%d:0] %s_pins%d = {%s};" % (width - 1, tag, index, ", ".join(reversed(pins))))
            module = "reference_" + name if tag == "ref" else name
            connections = [".%s(%s%d[%d])" % (o, tag, index, k) for k, o in enumerate(outputs)]
            connections += [".%s(%s_pins%d[%d])" % (p, tag, index, k) for k, p in enumerate(inputs)]
            lines.append("  %s u_%s%d (%s);" % (module, tag, index, ", ".join(connections)))
        body.append("    for (i = 0; i < %d; i = i + 1) begin" % 4 ** width)
        body.append("      in%d = i; #1; vectors = vectors + 1;" % index)
        body.append("      if (ref%d !== new%d) begin failures = failures + 1; "
                    "$display(\"MISMATCH %s %%b: %%b %%b\", in%d, ref%d, new%d); end" % (index, index, name, index, index, index))
        body.append("    end")
    lines.append("  integer i;")
    lines.append("  initial begin")
    lines += body
    lines.append('    $display("checked %0d vectors, %0d failures", vectors, failures);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    expected = sum(4 ** len(function[1]) for _, function in cells)

    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "check.v")
        with open(source, "w") as f:
            f.write("\n".join(lines) + "\n")
            for name, _ in cells:
                f.write(re.sub(r"^module %s\b" % name, "module reference_" + name, original[name]) + "\n")
                f.write(converted[name] + "\n")
        program = os.path.join(folder, "check.vvp")
        subprocess.run(["iverilog", "-g2012", "-o", program, source], check=True)
        result = subprocess.run(["vvp", "-n", program], check=True, capture_output=True, text=True).stdout
    match = re.search(r"checked (\d+) vectors, (\d+) failures", result)
    if not match or int(match.group(1)) != expected:
        sys.exit("sim_cells: the cell check did not run to the end\n" + result[-3000:])
    return expected, set(re.findall(r"^MISMATCH (\w+) ", result, re.M))


def convert(kind, name, text, fast):
    if kind == "primitive":
        return text
    if fast and fast_flop(name):
        return fast_flop(name)
    text = SPECIFY.sub("", text)
    trimmed = TIMING.sub(r"\1", text)
    helpers = set(re.findall(r"\b(\w+__bar|adacond\d+|int_twire_\d+)\b", trimmed))
    if not helpers:
        text = trimmed
    else:
        # scan flops use some timing gates in their function, so those keep them, declared up front
        timing = text[text.index("// Timing"):]
        wires = "".join(re.findall(r"^\s*wire [^;]*;\n", timing, re.M))
        text = text[:text.index("// Timing")] + re.sub(r"^\s*wire [^;]*;\n", "", timing, flags=re.M)
        text = text.replace("\t// Function", wires + "\t// Function", 1)
    text = re.sub(r"^\s*wire delayed_[^;]*;\n", "", text, flags=re.M)
    text = DELAYED.sub(r"\1", text)
    if "altos_dff" in text:
        text, count = re.subn(r"\bbuf \((QN?), (int_fwire_IQN?)\);", r"buf #%s (\1, \2);" % CLOCK_TO_Q, text)
        if count != 1:
            sys.exit("sim_cells: no single output buffer in flop %s" % name)
    return text


def main():
    args = [a for a in sys.argv[1:] if a not in ("--fast-flops", "--table-cells")]
    fast = "--fast-flops" in sys.argv[1:]
    tables = "--table-cells" in sys.argv[1:]
    if len(args) != 2:
        sys.exit("usage: sim_cells.py [--fast-flops] [--table-cells] STDCELL_DIR OUTPUT")
    source, output = args
    files = sorted(glob.glob(os.path.join(source, "*RVT*.v"))) + [os.path.join(source, "empty.v")]
    missing = [f for f in files if not os.path.isfile(f)]
    if len(files) < 2 or missing:
        sys.exit("sim_cells: cell models not found in %s" % source)

    seen = {}
    for path in files:
        with open(path) as f:
            for match in BLOCK.finditer(f.read()):
                kind, name = match.group(1), match.group(2)
                if name not in seen:
                    seen[name] = convert(kind, name, match.group(0).strip("\n"), fast)

    checked, formulas = 0, 0
    if tables:
        original = {name: text for name, text in seen.items() if text.startswith("module")}
        converted = {}
        for name, text in original.items():
            cell = formula_cell(name, text)
            if cell:
                converted[name] = cell
        # a formula whose X behaviour differs from the platform model falls back to the table
        _, differ = check_cells(original, converted)
        formulas = len(converted) - len(differ)
        for name, text in original.items():
            if name in differ or name not in converted:
                cell = table_cell(name, text)
                if cell:
                    converted[name] = cell
                else:
                    converted.pop(name, None)
        checked, differ = check_cells(original, converted)
        if differ:
            sys.exit("sim_cells: cells differ from the platform models: %s" % ", ".join(sorted(differ)))
        seen.update(converted)

    os.makedirs(os.path.dirname(os.path.abspath(output)), exist_ok=True)
    with open(output, "w") as f:
        f.write("// Generated by dv/gate/sim_cells.py from %s\n`timescale 1ns/10ps\n\n" % source)
        for text in seen.values():
            f.write(text + "\n\n")
    print("sim_cells: %d cells and primitives from %d files" % (len(seen), len(files)))
    if tables:
        print("sim_cells: %d combinational cells as formulas and %d as tables, equal to the platform models on "
              "%d input vectors" % (formulas, len(converted) - formulas, checked))


if __name__ == "__main__":
    main()
