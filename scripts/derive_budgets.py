#!/usr/bin/env python3
"""Write syn/budgets.tcl, the port budgets of the laid-out units, from a units.rpt of make synth."""

import argparse
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MINIMUM_SLACK = 100.0
STEP = 10

HEADER_RE = re.compile(r"^budget (\d+(?:\.\d+)?) (\d+(?:\.\d+)?) period (\d+(?:\.\d+)?)$")
PORT_RE = re.compile(r"^port (\S+) (\S+) (input|output) (cell|port|clock|open|drivers=\d+) "
                     r"(-|-?\d+\.\d) (-|-?\d+\.\d)(?: \d+(?:\.\d+)?)?$")
INSTANCE_RE = re.compile(r"^instance (\S+) (\S+)$")
LINK_RE = re.compile(r"^link (\S+) (\S+)$")
BIT_RE = re.compile(r"^(.*)\[(\d+)\]$")


def time_or_none(text):
    return None if text == "-" else float(text)


def read_report(path):
    """Far and near sides per (module, direction, bus) and bit, the bit of each pin, and the links."""
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "=== units.rpt" or lines[-1] != "=== end":
        sys.exit(f"derive_budgets: {path} is not a complete units.rpt")
    header = None
    modules = {}
    sides = defaultdict(lambda: defaultdict(list))
    pins = {}
    links = []
    for number, line in enumerate(lines[1:-1], 2):
        kind = line.split(" ", 1)[0]
        pattern = {"budget": HEADER_RE, "instance": INSTANCE_RE, "port": PORT_RE,
                   "link": LINK_RE}.get(kind)
        if kind in ("module", "path"):
            continue
        match = pattern.match(line) if pattern else None
        if not match:
            sys.exit(f"derive_budgets: {path}:{number}: unparsed line: {line}")
        if kind == "budget":
            header = tuple(float(value) for value in match.groups())
        elif kind == "instance":
            modules[match.group(1)] = match.group(2)
        elif kind == "link":
            links.append(match.groups())
        else:
            instance, name, direction, source, before, after = match.groups()
            if instance not in modules:
                sys.exit(f"derive_budgets: {path}:{number}: port of unlisted instance {instance}")
            if source == "clock":
                continue
            before, after = time_or_none(before), time_or_none(after)
            far, near = (before, after) if direction == "input" else (after, before)
            if far is None:
                continue
            bit = BIT_RE.match(name)
            bus, index = (bit.group(1), int(bit.group(2))) if bit else (name, None)
            key = (modules[instance], direction, bus)
            sides[key][index].append((far, near or 0.0))
            pins[f"{instance}/{name}"] = (key, index)
    if header is None:
        sys.exit(f"derive_budgets: {path} has no budget line")
    if not links:
        sys.exit(f"derive_budgets: {path} has no link lines, so the two ends of a net "
                 "cannot be matched")
    return header, sides, pins, links


def round_step(value):
    return int(math.floor(value / STEP + 0.5)) * STEP


def worst(pairs):
    return max(far for far, _ in pairs), max(near for _, near in pairs)


def derive(sides, links, pins, default, period):
    """Budget of every listed port bit, and the bits left short of the minimum slack.

    We work with the time at which the signal is due at the port: the period
    less the budget for an output, the budget itself for an input. A group of
    bits may be due anywhere from its near side to the period less its far
    side (output), or from its far side to the period less its near side
    (input), with the worst bit of the group on each side.
    """
    group_of = {}
    members = {}
    due = {}
    bounds = {}
    listed = set()
    short = set()
    for key, bits in sides.items():
        module, direction, bus = key
        limit = default[direction]

        # Rule: one budget for the bus while it leaves 100 ps to share, else one per bit
        far, near = worst([pair for pairs in bits.values() for pair in pairs])
        groups = [sorted(bits, key=lambda index: -1 if index is None else index)]
        if far > limit and period - far - near < MINIMUM_SLACK:
            groups = [[index] for index in groups[0]]
        for group in groups:
            name = (key, group[0])
            members[name] = [(key, index) for index in group]
            for index in group:
                group_of[(key, index)] = name
            far, near = worst([pair for index in group for pair in bits[index]])
            if direction == "output":
                bounds[name] = (near, period - far)
            else:
                bounds[name] = (far, period - near)
            if far <= limit:
                due[name] = period - limit if direction == "output" else limit
                continue
            slack = period - far - near
            if slack < MINIMUM_SLACK:
                budget = int(math.ceil(far / STEP)) * STEP
                short.add(name)
            else:
                budget = round_step(far + slack / 2)
            due[name] = period - budget if direction == "output" else budget
            listed.add(name)

    # Two ends of one net
    #
    # The driver's far side is the receiver's near side, and the other way
    # round, so both ends see the same paths. Where either end is listed, the
    # driver must be due no later than the receiver expects. We move both to
    # the middle of the times that fit both ends, which keeps the halving of
    # the rule for a single net, and only ever make a driver earlier or a
    # receiver later, so every change also helps the other nets of that group.
    changed = True
    while changed:
        changed = False
        for driver_pin, receiver_pin in links:
            if driver_pin not in pins or receiver_pin not in pins:
                continue
            driver = group_of[pins[driver_pin]]
            receiver = group_of[pins[receiver_pin]]
            if driver not in listed and receiver not in listed:
                continue
            if due[driver] <= due[receiver]:
                continue
            low = max(bounds[driver][0], bounds[receiver][0])
            high = min(bounds[driver][1], bounds[receiver][1])
            if high - low < MINIMUM_SLACK:
                short.update((driver, receiver))
            target = round_step((low + high) / 2)
            due[driver] = min(due[driver], target)
            due[receiver] = max(due[receiver], target)
            listed.update((driver, receiver))
            changed = True

    budgets = {}
    for name in listed:
        direction = name[0][1]
        for unit in members[name]:
            budgets[unit] = int(period - due[name] if direction == "output" else due[name])
    return budgets, [unit for name in short for unit in members[name]]


def table_rows(budgets):
    """Adjacent bits of one bus with the same budget, as (module, direction, bus, first, last, budget)."""
    rows = []
    for (key, index), budget in sorted(budgets.items(),
                                       key=lambda item: (item[0][0], -1 if item[0][1] is None
                                                         else item[0][1])):
        module, direction, bus = key
        if (rows and index is not None and rows[-1][:3] == [module, direction, bus]
                and rows[-1][4] == index - 1 and rows[-1][5] == budget):
            rows[-1][4] = index
            continue
        first = "-" if index is None else index
        rows.append([module, direction, bus, first, first, budget])
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", type=Path, help="units.rpt of make synth, with its link lines")
    parser.add_argument("--commit", required=True, help="commit of the synthesized netlist")
    parser.add_argument("--output", type=Path, default=ROOT / "syn" / "budgets.tcl")
    args = parser.parse_args()

    (budget_in, budget_out, period), sides, pins, links = read_report(args.report)
    budgets, short = derive(sides, links, pins, {"input": budget_in, "output": budget_out},
                            period)
    rows = table_rows(budgets)

    lines = [
        f"# Generated by scripts/derive_budgets.py from units.rpt of the netlist of commit "
        f"{args.commit}, do not edit",
        "#",
        "# Budget outside the unit in ps per module and port, input or output. The bits",
        "# are a range, or - for a scalar port. Ports not listed keep the SDC's values.",
    ]
    if short:
        lines.append("#")
        lines.append(f"# These bits have less than {MINIMUM_SLACK:.0f} ps to share, and make synth "
                     "fails on them:")
        for (module, direction, bus), index in sorted(short, key=str):
            name = bus if index is None else f"{bus}[{index}]"
            lines.append(f"#   {module} {direction} {name}")
    lines.append("set port_budgets {")
    for module, direction, bus, first, last, budget in rows:
        lines.append(f"  {{{module} {direction} {bus} {first} {last} {budget}}}")
    lines.append("}")
    args.output.write_text("\n".join(lines) + "\n")
    print(f"derive_budgets: {len(rows)} entries on {len(budgets)} port bits, {len(short)} bits "
          f"short of {MINIMUM_SLACK:.0f} ps, written to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
