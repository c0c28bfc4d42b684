#!/usr/bin/env python3
"""Summarize and check the synthesis and STA results of make synth."""

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

# Plan figures for the weight store: two banks of 32 weight slices of ten
# words and eight bias slices of six words, 72-bit codewords
STORE_BANKS = 2
STORE_WORDS = 32 * 10 + 8 * 6
STORE_WIDTH = 72

REPORTS = ["checks.rpt", "setup_wc.rpt", "hold_wc.rpt", "hold_bc.rpt", "setup_bc.rpt"]
PNR_DIR = Path(__file__).resolve().parent.parent / "syn" / "pnr"

errors = []


def fail(message):
    errors.append(message)


# Liberty

def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        chunks = re.split(r"\n\s*cell\s*\(\s*\"?", text)[1:]
        for chunk in chunks:
            name = re.match(r"([\w]+)", chunk).group(1)
            area = re.search(r"\barea\s*:\s*([\d.]+)", chunk)
            if not area:
                fail(f"liberty {path}: cell {name} has no area")
                continue
            kind = "comb"
            if re.search(r"\n\s*ff\s*\(", chunk):
                kind = "flop"
            elif re.search(r"\n\s*latch\s*\(", chunk):
                kind = "latch"
            cells[name] = (float(area.group(1)), kind)
    return cells


# Gate-level netlist

NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
INSTANCE_RE = re.compile(r"^  " + NAME + r"\s+" + NAME + r"\s*\($")
MODULE_RE = re.compile(r"^module\s+" + NAME + r"\s*\(")


def clean(name):
    return name[1:] if name.startswith("\\") else name


def read_netlist(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                current = clean(match.group(1))
                modules[current] = []
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = INSTANCE_RE.match(line)
            if match and current is not None:
                modules[current].append((clean(match.group(1)), clean(match.group(2))))
    return modules


def walk(modules, library, module, prefix, sink):
    """Yield (path, lib cell) for every leaf cell below module."""
    for cell_type, name in modules[module]:
        path = prefix + name
        if cell_type in library:
            sink.append((path, cell_type))
        elif cell_type in modules:
            walk(modules, library, cell_type, path + ".", sink)
        else:
            fail(f"netlist: {path} has unknown type {cell_type}")


def unit_table(modules, library, top):
    units = defaultdict(lambda: {"cells": 0, "area": 0.0, "flops": 0, "latches": 0})
    leaves = []
    walk(modules, library, top, "", leaves)
    for path, cell_type in leaves:
        first = path.split(".")[0]
        unit = first if "." in path else "(top)"
        area, kind = library[cell_type]
        row = units[unit]
        row["cells"] += 1
        row["area"] += area
        row["flops"] += kind == "flop"
        row["latches"] += kind == "latch"
    return units, leaves


# Independent elaboration (RTLIL from read_slang --keep-hierarchy)

def read_rtlil(path):
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                current = {"cells": [], "wires": {}}
                modules[words[1].lstrip("\\")] = current
            elif words[0] == "cell" and current is not None and words[1].startswith("\\"):
                current["cells"].append((words[1][1:], words[2].lstrip("\\")))
            elif words[0] == "wire" and current is not None:
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                current["wires"][words[-1].lstrip("\\")] = width
    return modules


def elaborated_instances(modules, top):
    found = defaultdict(list)

    def visit(module, prefix):
        for cell_type, name in modules[module]["cells"]:
            if cell_type not in modules:
                continue
            path = prefix + name
            base = cell_type.split("$")[0]
            found[base].append((path, cell_type))
            visit(cell_type, path + ".")

    visit(top, "")
    return found


# Netlist check

def register_name(path):
    """Strip the mapped-cell suffix: a.b.copy0[3]$_DFFE_PN0P_ -> a.b.copy0[3]."""
    return path.split("$")[0]


def check_netlist(leaves, library, elab, top):
    flops = {}
    latches = {}
    for path, cell_type in leaves:
        kind = library[cell_type][1]
        if kind == "flop":
            flops[register_name(path)] = cell_type
        elif kind == "latch":
            latches[register_name(path)] = cell_type

    instances = elaborated_instances(elab, top)
    results = []

    # Triplicated registers
    tmr = instances["sae_tmr_reg"]
    bad = 0
    bits_total = 0
    for path, module in tmr:
        width = elab[module]["wires"].get("d")
        if width is None:
            fail(f"elaboration: {path} has no port d")
            continue
        bits_total += width
        for copy in range(3):
            for bit in range(width):
                names = [f"{path}.copy{copy}[{bit}]"]
                if width == 1:
                    names.append(f"{path}.copy{copy}")
                if not any(name in flops for name in names):
                    bad += 1
                    if bad <= 10:
                        fail(f"tmr: {path} copy {copy} bit {bit} missing")
    if bad > 10:
        fail(f"tmr: {bad} copies missing in all")
    results.append(("sae_tmr_reg instances", len(tmr), f"{bits_total} bits, {3 * bits_total} flops expected", bad))

    # Reset synchronizers
    syncs = instances["sae_reset_sync"]
    bad = 0
    for path, _ in syncs:
        count = sum(1 for name in flops if name.startswith(path + "."))
        if count != 2:
            bad += 1
            fail(f"reset sync: {path} has {count} flops, expected 2")
    if len(syncs) != 3:
        fail(f"reset sync: {len(syncs)} instances, expected 3")
    results.append(("sae_reset_sync instances", len(syncs), "2 flops each", bad))

    # Clock gates
    gates = instances["sae_clock_gate"]
    bad = 0
    for path, _ in gates:
        found = [f"{path}.en_latch{copy}" in latches for copy in range(3)]
        if not all(found):
            bad += 1
            if bad <= 10:
                fail(f"clock gate: {path} has {sum(found)} of 3 latches")
    if bad > 10:
        fail(f"clock gate: {bad} gates short of latches in all")
    if len(latches) != 3 * len(gates):
        fail(f"latches: {len(latches)} in netlist, {3 * len(gates)} expected from clock gates")
    results.append(("sae_clock_gate instances", len(gates), f"{len(latches)} latches", bad))

    # Weight-store storage
    banks = [path for path, _ in instances["sae_weight_bank"]]
    if len(banks) != STORE_BANKS:
        fail(f"weight store: {len(banks)} banks, expected {STORE_BANKS}")
    storage = 0
    for bank in banks:
        words = 0
        for path, module in instances["sae_regfile"]:
            if not path.startswith(bank + "."):
                continue
            width = elab[module]["wires"].get("wr_data")
            if width != STORE_WIDTH:
                fail(f"weight store: {path} is {width} bits wide, expected {STORE_WIDTH}")
            words += sum(1 for p, _ in gates if p.startswith(path + ".g_word["))
            storage += sum(1 for name in flops
                           if name.startswith(path + ".g_word[") and ".word_q" in name)
        if words != STORE_WORDS:
            fail(f"weight store: {bank} has {words} words, expected {STORE_WORDS}")
    expected = STORE_BANKS * STORE_WORDS * STORE_WIDTH
    if storage != expected:
        fail(f"weight store: {storage} storage flops, expected {expected}")
    results.append(("weight-store storage flops", storage, f"{expected} expected", int(storage != expected)))
    return results


# STA reports

SECTION_RE = re.compile(r"^(=== \S+|=== end|--- \w+)$")
PATH_LINE_RE = re.compile(r"^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+)?\s*([\^v]\s)?\s*(.*)$")
SLACK_RE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
GROUP_ROW_RE = re.compile(r"^(\S.*?)\s+(-?\d+\.\d+)$")
BORROW_RE = re.compile(r"^(clk pulse width|library setup time|max time borrow|actual time borrow"
                       r"|open edge clock latency|clock latency|time borrowed)\s+(-?\d+\.\d+)$")
FIXED_LINES = {
    "Group Slack", "Time Borrowing Information", "Delay Time Description",
    "(Path is unconstrained)", "No paths found.",
}
KEYED_RE = re.compile(r"^(Startpoint|Endpoint|Path Group|Path Type|Corner|Scene|Mode): (.*)$")
CELL_RE = re.compile(r"^(\S+)/(\S+) \((\w+)\)$")


def read_report(directory, name):
    path = directory / name
    if not path.exists():
        fail(f"report {path} is missing")
        return None
    lines = path.read_text().splitlines()
    if not lines or lines[0] != f"=== {name}" or lines[-1] != "=== end":
        fail(f"report {path} is truncated")
        return None
    return lines


def parse_paths(lines, name):
    """Return (group slacks, paths). Every line must match a known form."""
    groups = {}
    paths = []
    path = None
    section = None
    for number, line in enumerate(lines, 1):
        text = line.strip()
        squeezed = " ".join(text.split())
        if text.startswith("--- "):
            section = text[4:]
        if not text or SECTION_RE.match(text) or set(text) == {"-"} or squeezed in FIXED_LINES:
            if squeezed == "(Path is unconstrained)" and path is not None:
                path["unconstrained"] = True
            continue
        keyed = KEYED_RE.match(text)
        if keyed:
            key, value = keyed.groups()
            if key == "Startpoint":
                path = {"start": value.split(" ")[0], "end": None, "group": None, "section": section,
                        "slack": None, "cells": [], "unconstrained": False, "arrived": False}
                paths.append(path)
            elif path is not None and key == "Endpoint":
                path["end"] = value.split(" ")[0]
            elif path is not None and key == "Path Group":
                path["group"] = value
            continue
        if text.startswith("(") and text.endswith(")"):
            continue
        match = SLACK_RE.match(text)
        if match and path is not None:
            path["slack"] = float(match.group(1))
            continue
        if BORROW_RE.match(squeezed):
            continue
        match = PATH_LINE_RE.match(line)
        if match and path is not None:
            description = match.group(4)
            if description == "data arrival time":
                path["arrived"] = True
            elif not path["arrived"]:
                cell = CELL_RE.match(description)
                if cell:
                    path["cells"].append(cell.group(1))
            continue
        match = GROUP_ROW_RE.match(text)
        if match and path is None:
            groups[match.group(1)] = float(match.group(2))
            continue
        fail(f"{name}:{number}: unparsed line: {text}")
    return groups, paths


def levels(path):
    """Logic levels: cells on the data path, less the start and end points."""
    cells = path["cells"][:-1] if path["cells"] else []
    return sum(1 for cell in cells if cell != path["start"])


def register_base(pin):
    """Register name without bit index, copy number or cell suffix."""
    name = pin.split("$")[0]
    name = re.sub(r"\[\d+\]$", "", name)
    return re.sub(r"([./])(copy|en_latch)\d$", r"\1\2", name)


def distinct_worst(paths, count):
    chosen = []
    seen = set()
    for path in sorted(paths, key=lambda path: path["slack"]):
        key = (register_base(path["start"]), register_base(path["end"]))
        if key not in seen:
            seen.add(key)
            chosen.append(path)
        if len(chosen) == count:
            break
    return chosen


def unit_of(pin):
    """First hierarchy level of a pin; ports and top-level cells are (top)."""
    match = re.match(r"([^/.]+)[/.]", pin)
    return match.group(1) if match else "(top)"


def check_reports(directory):
    summary = {}
    reports = {name: read_report(directory, name) for name in REPORTS}

    lines = reports["checks.rpt"]
    if lines is not None:
        if "--- unconstrained" not in lines:
            fail("checks.rpt: section 'unconstrained' is missing")
        else:
            split = lines.index("--- unconstrained")
            for line in lines[1:split]:
                if line.strip():
                    fail(f"checks.rpt: check_setup: {line.strip()}")
            counts = {}
            for line in lines[split + 1:-1]:
                match = re.match(r"^(register clock pins|clock-only endpoints|dead-end pins): (\d+)$", line)
                if match:
                    counts[match.group(1)] = int(match.group(2))
                elif line.startswith("unconstrained "):
                    fail(f"checks.rpt: {line}")
                else:
                    fail(f"checks.rpt: unparsed line: {line}")
            if len(counts) != 3:
                fail("checks.rpt: clock pin counts are missing")
            else:
                summary["clock pins"] = counts

    for name, kind in (("setup_wc.rpt", "setup"), ("hold_bc.rpt", "hold")):
        lines = reports[name]
        if lines is None:
            continue
        groups, paths = parse_paths(lines, name)
        if not groups or not paths:
            fail(f"{name}: no slack table or no paths")
            continue
        if any(path["slack"] is None or path["end"] is None for path in paths):
            fail(f"{name}: a path without endpoint or slack")
        summary[kind] = (min(groups.values()), groups, paths)

    for name in ("hold_wc.rpt", "setup_bc.rpt"):
        lines = reports[name]
        if lines is None:
            continue
        groups, _ = parse_paths(lines, name)
        if not groups:
            fail(f"{name}: no slack table")
            continue
        summary[name] = min(groups.values())
    return summary


# Unit port budgets

TIME = r"(-|-?\d+\.\d)"
UNIT_LINE_RES = {
    "budget": re.compile(r"^budget (\d+(?:\.\d+)?) (\d+(?:\.\d+)?) period (\d+(?:\.\d+)?)$"),
    "module": re.compile(r"^module (\S+)$"),
    "instance": re.compile(r"^instance (\S+) (\S+)$"),
    "port": re.compile(r"^port (\S+) (\S+) (input|output) (cell|port|clock|open|drivers=\d+) "
                       + TIME + " " + TIME + r" (\d+(?:\.\d+)?)$"),
    "link": re.compile(r"^link (\S+) (\S+)$"),
    "path": re.compile(r"^path (\S+) (\S+) (\S+)$"),
    "through": re.compile(r"^through (\S+) (\S+) (\S+) (\d+\.\d)$"),
}


def unit_modules(directory):
    modules = []
    for config in sorted(directory.glob("*.mk")):
        match = re.search(r"^export DESIGN_NAME\s*=\s*(\S+)", config.read_text(), re.M)
        if match:
            modules.append(match.group(1))
        else:
            fail(f"{config}: no DESIGN_NAME")
    if not modules:
        fail(f"no unit settings in {directory}")
    return modules


def time_or_none(text):
    return None if text == "-" else float(text)


def read_units(directory, modules, elab, top):
    """Parse units.rpt and return (default budgets, instances, ports, links, paths, throughs)."""
    lines = read_report(directory, "units.rpt")
    if lines is None:
        return None
    budget = None
    listed = []
    instances = {}
    ports = []
    links = []
    paths = {}
    throughs = []
    for number, line in enumerate(lines[1:-1], 2):
        kind = line.split(" ", 1)[0]
        match = UNIT_LINE_RES[kind].match(line) if kind in UNIT_LINE_RES else None
        if not match:
            fail(f"units.rpt:{number}: unparsed line: {line}")
            continue
        if kind == "budget":
            budget = tuple(float(value) for value in match.groups())
        elif kind == "module":
            listed.append(match.group(1))
        elif kind == "instance":
            instances[match.group(1)] = match.group(2)
        elif kind == "port":
            instance, name, direction, source, before, after, limit = match.groups()
            if instance not in instances:
                fail(f"units.rpt:{number}: port of unlisted instance {instance}")
                continue
            ports.append({"instance": instance, "module": instances[instance], "name": name,
                          "direction": direction, "source": source,
                          "before": time_or_none(before), "after": time_or_none(after),
                          "budget": float(limit)})
        elif kind == "link":
            links.append(match.groups())
        elif kind == "through":
            instance, source, target, delay = match.groups()
            throughs.append((instance, source, target, float(delay)))
        else:
            pin, start, end = match.groups()
            paths[pin] = (start, end)

    if budget is None:
        fail("units.rpt: budget line is missing")
        return None
    if sorted(listed) != sorted(modules):
        fail(f"units.rpt: modules {sorted(listed)} differ from syn/pnr {sorted(modules)}")

    # Every elaborated instance of a laid-out module must be a netlist instance
    expected = elaborated_instances(elab, top)
    found = {path.replace("/", "."): module for path, module in instances.items()}
    for module in modules:
        if not expected.get(module):
            fail(f"units: no instance of {module} in the elaboration")
        missing = [path for path, _ in expected.get(module, []) if found.get(path) != module]
        if missing:
            fail(f"units: {len(missing)} of {len(expected[module])} instances of {module} are "
                 f"not in the netlist (flattened by synthesis?), for example {missing[0]}")
    return budget, instances, ports, links, paths, throughs


def port_sides(port):
    """Far and near side of a port (None where it has no path or is not checked)."""
    if port["source"] == "clock":
        return None, None
    if port["direction"] == "input":
        far = port["before"] if port["source"] == "cell" else None
        return far, port["after"]
    return port["after"], port["before"]


def port_margins(port, period):
    """Margin of the far side to the budget and of the near side to the rest of the period."""
    far, near = port_sides(port)
    far_margin = None if far is None else port["budget"] - far
    near_margin = None if near is None else period - port["budget"] - near
    return far_margin, near_margin


def smaller(first, second):
    if first is None:
        return second
    if second is None:
        return first
    return min(first, second)


def bus_name(name):
    return re.sub(r"\[\d+\]$", "", name)


def report_units(units):
    (budget_in, budget_out, period), instances, ports, links, paths, throughs = units
    default = {"input": budget_in, "output": budget_out}
    modules = defaultdict(lambda: {"instances": set(), "ports": 0, "timed": 0, "clock": 0,
                                   "listed": 0, "budgets": set(), "far": None, "near": None,
                                   "over": 0})
    buses = {}
    budgets = {}
    for port in ports:
        row = modules[port["module"]]
        row["instances"].add(port["instance"])
        row["ports"] += 1
        budgets[f"{port['instance']}/{port['name']}"] = port
        if port["source"] == "clock":
            row["clock"] += 1
            continue
        if port["before"] is not None or port["after"] is not None:
            row["timed"] += 1
        if port["budget"] != default[port["direction"]]:
            row["listed"] += 1
        row["budgets"].add(port["budget"])
        far_margin, near_margin = port_margins(port, period)
        row["far"] = smaller(row["far"], far_margin)
        row["near"] = smaller(row["near"], near_margin)
        if far_margin is None and near_margin is None:
            continue
        key = (port["module"], bus_name(port["name"]), port["direction"])
        bus = buses.setdefault(key, {"bits": 0, "over": 0, "instances": set(), "budgets": set(),
                                     "far": None, "near": None, "worst": None})
        bus["bits"] += 1
        bus["budgets"].add(port["budget"])
        bus["far"] = smaller(bus["far"], far_margin)
        bus["near"] = smaller(bus["near"], near_margin)
        margin = smaller(far_margin, near_margin)
        if margin < -0.05:
            row["over"] += 1
            bus["over"] += 1
            bus["instances"].add(port["instance"])
            if bus["worst"] is None or margin < bus["worst"][0]:
                bus["worst"] = (margin, port)

    def show(value):
        return "-" if value is None else f"{value:.1f}"

    def span(values):
        low, high = min(values), max(values)
        return f"{low:.0f}" if low == high else f"{low:.0f} to {high:.0f}"

    print(f"Unit ports: {len(instances)} instances of {len(modules)} laid-out modules. "
          f"A port takes its budget from syn/budgets.tcl, or {budget_in:.0f} ps before an input "
          f"and {budget_out:.0f} ps after an output. The far side must fit in the budget and "
          f"the near side in the rest of the {period:.0f} ps period.")
    print()
    print("| Module | Instances | Ports | Timed | Listed | Budgets (ps) "
          "| Far-side margin (ps) | Near-side margin (ps) | Ports over budget |")
    print("|---|---:|---:|---:|---:|---:|---:|---:|---:|")
    for module in sorted(modules):
        row = modules[module]
        budget_span = span(row["budgets"]) if row["budgets"] else "-"
        print(f"| {module} | {len(row['instances'])} | {row['ports']} | {row['timed']} "
              f"| {row['listed']} | {budget_span} | {show(row['far'])} | {show(row['near'])} "
              f"| {row['over']} |")
    print()

    # Tightest buses
    listed_buses = [item for item in buses.items()
                    if item[1]["budgets"] != {default[item[0][2]]}]
    tightest = sorted(listed_buses, key=lambda item: smaller(item[1]["far"], item[1]["near"]))
    print("Listed ports with the smallest margin on either side, by bus:")
    print()
    print("| Module | Port | Direction | Bits | Budget (ps) | Far-side margin (ps) "
          "| Near-side margin (ps) |")
    print("|---|---|---|---:|---:|---:|---:|")
    for (module, bus_label, direction), bus in tightest[:10]:
        print(f"| {module} | {bus_label} | {direction} | {bus['bits']} | {span(bus['budgets'])} "
              f"| {show(bus['far'])} | {show(bus['near'])} |")
    print()

    # Nets between two units
    #
    # Both ends of a net take their budgets from the same times, so the driver
    # must be ready (period less its output budget) no later than the receiver
    # assumes (its input budget). Only nets without glue are compared. A net
    # with the SDC's values at both ends is counted but not checked. There the
    # two layouts may claim 1,500 ps of the same period, and only the far-side
    # check above holds each of them to its share. A net is also only
    # counted, and so is a net without a timed path from the driver into the
    # receiver, which neither layout times.
    late = []
    uniform = 0
    untimed = 0
    for driver, receiver in links:
        if driver not in budgets or receiver not in budgets:
            fail(f"units.rpt: link {driver} {receiver} names an unlisted port")
            continue
        driver_port, receiver_port = budgets[driver], budgets[receiver]
        if driver_port["before"] is None or receiver_port["after"] is None:
            untimed += 1
            continue
        if driver_port["budget"] == budget_out and receiver_port["budget"] == budget_in:
            uniform += 1
            continue
        gap = period - driver_port["budget"] - receiver_port["budget"]
        if gap > 0.05:
            late.append((gap, driver, receiver))
    compared = len(links) - uniform - untimed
    print(f"Nets from a unit output straight to a unit input: {len(links)}. On {compared} "
          f"with a listed budget at one end or both, the driver may be later than the "
          f"receiver assumes on {len(late)}. {uniform} keep the SDC's values at both ends "
          f"and {untimed} have no timed path into the receiver, and these are not compared.")
    print()
    for gap, driver, receiver in sorted(late, reverse=True)[:10]:
        fail(f"unit budget: {driver} may be ready {gap:.0f} ps after {receiver} assumes")

    # Paths straight through a unit
    #
    # The layout holds a path from an input to an output of a unit to the
    # period less the budgets of both ports, and that must leave room for its
    # delay inside the unit.
    tight = []
    for instance, source, target, delay in throughs:
        ends = [budgets.get(f"{instance}/{name}") for name in (source, target)]
        if None in ends:
            fail(f"units.rpt: through {instance} {source} {target} names an unlisted port")
            continue
        room = period - ends[0]["budget"] - ends[1]["budget"] - delay
        tight.append((room, instance, source, target, delay))
    tight.sort()
    print(f"Paths straight through a unit, from an input to an output: {len(tight)} pairs of "
          f"port bits in {len({item[1] for item in tight})} instances. The period less both "
          f"budgets must hold the delay inside the unit.")
    print()
    if tight:
        print("| Instance | Input | Output | Delay inside (ps) | Room left (ps) |")
        print("|---|---|---|---:|---:|")
        for room, instance, source, target, delay in tight[:10]:
            print(f"| {instance} | {source} | {target} | {delay:.1f} | {room:.1f} |")
        print()
    for room, instance, source, target, delay in tight:
        if room < -0.05:
            fail(f"unit budget: {instance} {source} to {target} takes {delay:.1f} ps inside, "
                 f"{-room:.1f} ps more than its budgets leave")

    over = [(key, bus) for key, bus in buses.items() if bus["over"]]
    if not over:
        return
    print("Unit ports over budget on either side, by bus, with the worst path through the "
          "worst bit (times before and after that port):")
    print()
    print("| Module | Port | Direction | Bits | Instances | Worst port | Budget (ps) | Before (ps) "
          "| After (ps) | Far-side margin (ps) | Near-side margin (ps) | Start point | End point |")
    print("|---|---|---|---:|---:|---|---:|---:|---:|---:|---:|---|---|")
    for (module, bus_label, direction), bus in sorted(over, key=lambda item: item[1]["worst"][0]):
        margin, port = bus["worst"]
        far_margin, near_margin = port_margins(port, period)
        pin = f"{port['instance']}/{port['name']}"
        if pin not in paths:
            fail(f"units.rpt: no path through {pin}")
        start, end = paths.get(pin, ("-", "-"))
        print(f"| {module} | {bus_label} | {direction} | {bus['over']} | {len(bus['instances'])} "
              f"| {pin} | {port['budget']:.0f} | {show(port['before'])} | {show(port['after'])} "
              f"| {show(far_margin)} | {show(near_margin)} | {start} | {end} |")
        side = "far" if far_margin is not None and far_margin <= margin else "near"
        fail(f"unit budget: {module} {direction} {bus_label} ({bus['over']} bits in "
             f"{len(bus['instances'])} instances) is {-margin:.1f} ps over on its {side} side "
             f"at {pin}, budget {port['budget']:.0f} ps")
    print()


# Reset release

RESET_CHECKS = ["recovery", "removal", "setup", "hold", "setup_gating", "hold_gating"]
RESET_SOURCES = ["synchronizers", "rst_n"]
RESET_LINE_RES = {
    "corner": re.compile(r"^corner (WC|BC)$"),
    "async": re.compile(r"^async pins (\d+)$"),
    "check": re.compile(r"^check (\S+) (\S+) " + TIME + r" (\S+) (\S+) (\d+) (\d+)$"),
    "port": re.compile(r"^port (\S+) (\S+) (\S+) " + TIME + " " + TIME + "$"),
}
TREE_LINE_RES = {
    "buffer": re.compile(r"^buffer (\S+) fanout (\d+) buffers (\d+) largest (\d+)$"),
    "tree": re.compile(r"^tree (\S+) (\d+) (\d+) (\d+)$"),
    "inner": re.compile(r"^inner (\d+) unbuffered (\d+)$"),
    "unbuffered": re.compile(r"^unbuffered (\S+) (\d+)$"),
    "port": re.compile(r"^port (\S+) (\S+) (\S+) (\S+)$"),
}


def read_reset_tree(directory):
    path = directory / "reset_tree.txt"
    if not path.exists():
        fail(f"{path} is missing")
        return None
    tree = {"buffer": None, "nets": [], "ports": 0, "inner": None}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        kind = line.split(" ", 1)[0]
        match = TREE_LINE_RES[kind].match(line) if kind in TREE_LINE_RES else None
        if not match:
            fail(f"reset_tree.txt:{number}: unparsed line: {line}")
        elif kind == "buffer":
            cell, fanout, buffers, largest = match.groups()
            tree["buffer"] = (cell, int(fanout), int(buffers), int(largest))
        elif kind == "inner":
            tree["inner"] = (int(match.group(1)), int(match.group(2)))
        elif kind == "unbuffered":
            fail(f"reset tree: {match.group(1)} inside a unit reaches {match.group(2)} "
                 f"asynchronous pins and is left unbuffered")
        elif kind == "tree":
            net, loads, ports, levels = match.groups()
            tree["nets"].append((net, int(loads), int(ports), int(levels)))
        else:
            tree["ports"] += 1
    if tree["buffer"] is None or tree["inner"] is None or not tree["nets"]:
        fail("reset_tree.txt: buffer, inner or tree lines are missing")
        return None
    return tree


def read_reset_report(directory, corner):
    name = f"reset_{corner.lower()}.rpt"
    lines = read_report(directory, name)
    if lines is None:
        return None
    checks = {}
    ports = {}
    seen_corner = None
    for number, line in enumerate(lines[1:-1], 2):
        kind = line.split(" ", 1)[0]
        match = RESET_LINE_RES[kind].match(line) if kind in RESET_LINE_RES else None
        if not match:
            fail(f"{name}:{number}: unparsed line: {line}")
        elif kind == "corner":
            seen_corner = match.group(1)
        elif kind == "check":
            check, source, slack, end, start, count, failing = match.groups()
            checks[(check, source)] = {"slack": time_or_none(slack), "end": end, "start": start,
                                       "count": int(count), "failing": int(failing)}
        elif kind == "port":
            instance, module, net, latest, earliest = match.groups()
            ports[(instance, net)] = {"module": module, "latest": time_or_none(latest),
                                       "earliest": time_or_none(earliest)}
    if seen_corner != corner:
        fail(f"{name}: corner line is missing or wrong")
    for check in RESET_CHECKS:
        for source in RESET_SOURCES:
            if (check, source) not in checks:
                fail(f"{name}: no line for {check} from {source}")
                continue
            row = checks[(check, source)]
            if row["count"] and row["slack"] is None:
                fail(f"{name}: {check} from {source} has paths but no slack")
    for check in ("recovery", "removal"):
        for source in RESET_SOURCES:
            if not checks.get((check, source), {}).get("count"):
                fail(f"{name}: no {check} check timed from {source}")
    return checks, ports


def report_resets(directory, units):
    """Print and check the reset release timing of reset_sta.tcl."""
    tree = read_reset_tree(directory)
    corners = {corner: read_reset_report(directory, corner) for corner in ("WC", "BC")}
    if tree is None or None in corners.values():
        return

    cell, fanout, buffers, largest = tree["buffer"]
    print(f"Reset release: every reset net buffered without placement ({buffers} {cell}, at most "
          f"{fanout} loads each, largest fanout left {largest}), with one port buffer per "
          f"laid-out unit instance, ideal clock and no wires.")
    print()
    print("| Net | Loads | Unit ports | Levels above the unit ports |")
    print("|---|---:|---:|---:|")
    for net, loads, ports, levels in tree["nets"]:
        print(f"| {net} | {loads} | {ports} | {levels} |")
    print()
    if largest > fanout + 8:
        fail(f"reset tree: a net keeps {largest} loads")

    print("| Check | From | WC slack (ps) | BC slack (ps) | Endpoints | Worst endpoint (WC) |")
    print("|---|---|---:|---:|---:|---|")
    for check in RESET_CHECKS:
        for source in RESET_SOURCES:
            rows = {corner: corners[corner][0].get((check, source)) for corner in corners}
            if None in rows.values():
                continue
            slacks = []
            for corner, row in rows.items():
                slacks.append("-" if row["slack"] is None else f"{row['slack']:.1f}")
                if row["slack"] is not None and row["slack"] < 0:
                    fail(f"reset: {check} from {source} at {corner} is {row['slack']:.1f} ps "
                         f"at {row['end']} ({row['failing']} endpoints)")
            print(f"| {check} | {source} | {slacks[0]} | {slacks[1]} | {rows['WC']['count']} "
                  f"| {rows['WC']['end']} |")
    print()

    # Unit reset ports against their input budgets
    if units is None:
        fail("reset: no units.rpt to take the reset port budgets from")
        return
    _, _, unit_ports, _, _, _ = units
    budgets = {}
    for port in unit_ports:
        if port["direction"] == "input" and re.match(r"^rst_(n|tmr_n\[\d+\])$", port["name"]):
            instance = port["instance"]
            budgets[instance] = min(budgets.get(instance, port["budget"]), port["budget"])
    late, early = corners["WC"][1], corners["BC"][1]
    if len(late) != tree["ports"] or set(late) != set(early):
        fail(f"reset: {tree['ports']} unit ports in the tree, {len(late)} at WC and "
             f"{len(early)} at BC")
    by_net = {}
    for key, row in sorted(late.items()):
        instance, net = key
        if instance not in budgets:
            fail(f"reset: {instance} has no reset input in units.rpt")
            continue
        earliest = early.get(key, {}).get("earliest")
        if row["latest"] is None or earliest is None:
            fail(f"reset: no arrival of {net} at {instance}")
            continue
        margin = budgets[instance] - row["latest"]
        entry = by_net.setdefault(net, {"count": 0, "worst": None, "earliest": None})
        entry["count"] += 1
        if entry["worst"] is None or margin < entry["worst"][0]:
            entry["worst"] = (margin, row["latest"], budgets[instance], instance)
        if entry["earliest"] is None or earliest < entry["earliest"][0]:
            entry["earliest"] = (earliest, instance)
        if margin < 0:
            fail(f"reset: {net} reaches {instance} at {row['latest']:.1f} ps at WC, "
                 f"{-margin:.1f} ps after its budget of {budgets[instance]:.0f} ps")
        if earliest < 0:
            fail(f"reset: {net} reaches {instance} at {earliest:.1f} ps at BC, before the clock")
    print("Reset arrival at the port buffers of the laid-out unit instances, latest at WC "
          "against the unit's reset input budget and earliest at BC:")
    print()
    print("| Net | Instances | Latest at WC (ps) | Budget (ps) | Margin (ps) | Latest instance "
          "| Earliest at BC (ps) |")
    print("|---|---:|---:|---:|---:|---|---:|")
    for net, entry in sorted(by_net.items()):
        margin, latest, budget, instance = entry["worst"]
        print(f"| {net} | {entry['count']} | {latest:.1f} | {budget:.0f} | {margin:.1f} "
              f"| {instance} | {entry['earliest'][0]:.1f} |")
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--elab", required=True, help="RTLIL of the unsynthesized design")
    parser.add_argument("--top", default="sae_top")
    parser.add_argument("--liberty", required=True, nargs="+")
    parser.add_argument("--worst", type=int, default=20)
    parser.add_argument("--pnr", type=Path, default=PNR_DIR, help="unit layout settings")
    args = parser.parse_args()

    for path in [args.netlist, args.elab] + args.liberty:
        if not Path(path).exists():
            print(f"synth_report: {path} is missing")
            return 1

    library = read_liberty(args.liberty)
    netlist = read_netlist(args.netlist)
    if args.top not in netlist:
        print(f"synth_report: top {args.top} not in {args.netlist}")
        return 1
    units, leaves = unit_table(netlist, library, args.top)

    print("| Unit | Cells | Area (um2) | Flops | Latches |")
    print("|---|---:|---:|---:|---:|")
    total = {"cells": 0, "area": 0.0, "flops": 0, "latches": 0}
    for unit in sorted(units):
        row = units[unit]
        for key in total:
            total[key] += row[key]
        print(f"| {unit} | {row['cells']} | {row['area']:.1f} | {row['flops']} | {row['latches']} |")
    print(f"| total | {total['cells']} | {total['area']:.1f} | {total['flops']} | {total['latches']} |")
    print()

    elab = read_rtlil(args.elab)
    if args.top not in elab:
        fail(f"elaboration: top {args.top} missing")
    else:
        print("| Netlist check | Count | Expected | Faults |")
        print("|---|---:|---|---:|")
        for label, count, expected, faults in check_netlist(leaves, library, elab, args.top):
            print(f"| {label} | {count} | {expected} | {faults} |")
        print()

    units = None
    if args.top in elab:
        units = read_units(args.reports, unit_modules(args.pnr), elab, args.top)
        if units is not None:
            report_units(units)
    report_resets(args.reports, units)

    summary = check_reports(args.reports)
    if "clock pins" in summary:
        counts = summary["clock pins"]
        print(f"Unconstrained: none at register data pins or outputs. "
              f"{counts['register clock pins']} register clock pins reached by the clock only, "
              f"{counts['dead-end pins']} dead-end pins (logic with no register or port after it)")
        print()
    if "setup" in summary:
        worst, groups, paths = summary["setup"]
        print(f"Worst setup slack at WC: {worst:.1f} ps "
              + ", ".join(f"{group} {slack:.1f}" for group, slack in groups.items()))
        if worst < 0:
            fail(f"negative setup slack at WC: {worst:.1f} ps")
        for section in ("flops", "latches", "outputs", "gating"):
            slacks = [path["slack"] for path in paths if path["section"] == section]
            if not slacks:
                fail(f"setup_wc.rpt: section {section} has no paths")
                continue
            print(f"- worst setup slack to {section}: {min(slacks):.1f} ps")
        flop_paths = [path for path in paths if path["section"] == "flops"]
        worst_paths = distinct_worst(flop_paths, args.worst)
        for section in ("latches", "gating", "outputs"):
            worst_paths += distinct_worst([path for path in paths if path["section"] == section], 1)
        by_unit = defaultdict(list)
        for path in worst_paths:
            by_unit[unit_of(path["end"])].append(path)
        print()
        print(f"Worst {args.worst} flop endpoints (one per register and start register), "
              "then the worst latch, gating check and output:")
        print()
        print("| Unit | Start point | End point | Slack (ps) | Levels |")
        print("|---|---|---|---:|---:|")
        for unit in sorted(by_unit, key=lambda unit: min(path["slack"] for path in by_unit[unit])):
            for path in sorted(by_unit[unit], key=lambda path: path["slack"]):
                print(f"| {unit} | {path['start']} | {path['end']} | {path['slack']:.1f} | {levels(path)} |")
        print()
    if "hold" in summary:
        worst, groups, _ = summary["hold"]
        print(f"Worst hold slack at BC: {worst:.1f} ps (ideal clocks, before hold repair)")
    for name, label in (("hold_wc.rpt", "hold slack at WC"), ("setup_bc.rpt", "setup slack at BC")):
        if name in summary:
            print(f"Worst {label}: {summary[name]:.1f} ps")

    if errors:
        print()
        for message in errors:
            print(f"FAIL: {message}")
        return 1
    print("synth_report: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
