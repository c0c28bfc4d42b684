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
THROUGH_RE = re.compile(r"^through (\S+) (\S+) (\S+) (\d+\.\d)$")
BIT_RE = re.compile(r"^(.*)\[(\d+)\]$")


def time_or_none(text):
    return None if text == "-" else float(text)


def read_report(path):
    """Far and near sides per (module, direction, bus) and bit, the bit of each pin, the links,
    and the longest delay from an input bit straight through to an output bit of each module."""
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "=== units.rpt" or lines[-1] != "=== end":
        sys.exit(f"derive_budgets: {path} is not a complete units.rpt")
    header = None
    modules = {}
    sides = defaultdict(lambda: defaultdict(list))
    pins = {}
    links = []
    through = {}
    for number, line in enumerate(lines[1:-1], 2):
        kind = line.split(" ", 1)[0]
        pattern = {"budget": HEADER_RE, "instance": INSTANCE_RE, "port": PORT_RE,
                   "link": LINK_RE, "through": THROUGH_RE}.get(kind)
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
        elif kind == "through":
            instance, source, target, delay = match.groups()
            if instance not in modules:
                sys.exit(f"derive_budgets: {path}:{number}: path through unlisted instance "
                         f"{instance}")
            key = (modules[instance], bit_key(source), bit_key(target))
            through[key] = max(through.get(key, 0.0), float(delay))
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
    return header, sides, pins, links, through


def bit_key(name):
    bit = BIT_RE.match(name)
    return (bit.group(1), int(bit.group(2))) if bit else (name, None)


def round_step(value):
    return int(math.floor(value / STEP + 0.5)) * STEP


def worst(pairs):
    return max(far for far, _ in pairs), max(near for _, near in pairs)


def derive(sides, links, pins, through, default, period, fixed=None):
    """Budget of every listed port bit, and the bits left short of the minimum slack.

    Ports of the modules in fixed (module to its kept budgets per (key, index))
    keep those budgets, and only the other end of each of their nets moves.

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
    split = set()
    bus_far = {key: worst([pair for pairs in bits.values() for pair in pairs])[0]
               for key, bits in sides.items()}
    for (module, (in_bus, _), (out_bus, _)), delay in through.items():
        source, target = (module, "input", in_bus), (module, "output", out_bus)
        if source in bus_far and target in bus_far:
            if period - bus_far[source] - delay - bus_far[target] < MINIMUM_SLACK:
                split.update((source, target))
    fixed = fixed or {}
    pinned = set()
    # A bus that meets pinned ports goes bit by bit, so each bit can meet its own
    for driver_pin, receiver_pin in links:
        if driver_pin in pins and receiver_pin in pins:
            ends = (pins[driver_pin][0], pins[receiver_pin][0])
            for key, other in (ends, ends[::-1]):
                if other[0] in fixed and key[0] not in fixed:
                    split.add(key)
    for key, bits in sides.items():
        module, direction, bus = key
        limit = default[direction]
        if module in fixed:
            for index in bits:
                name = (key, index)
                members[name] = [name]
                group_of[name] = name
                far, near = worst(bits[index])
                bounds[name] = (near, period - far) if direction == "output" else (far, period - near)
                budget = fixed[module].get(name, limit)
                due[name] = period - budget if direction == "output" else budget
                pinned.add(name)
                if name in fixed[module]:
                    listed.add(name)
            continue

        # Rule: one budget for the bus while it leaves 100 ps to share, else one per bit
        far, near = worst([pair for pairs in bits.values() for pair in pairs])
        groups = [sorted(bits, key=lambda index: -1 if index is None else index)]
        if key in split or (far > limit and period - far - near < MINIMUM_SLACK):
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

    # Paths straight through a unit
    #
    # The layout holds such a path to the period less the budgets of both of
    # its ports. Where that leaves the logic inside less than its own delay
    # and a third of the path's slack, the input and output get their far side
    # and a third of the slack each, and these become the latest an input and
    # the earliest an output may be due from then on.
    pairs = defaultdict(float)
    for (module, (in_bus, in_index), (out_bus, out_index)), delay in through.items():
        source = group_of.get(((module, "input", in_bus), in_index))
        target = group_of.get(((module, "output", out_bus), out_index))
        if source is not None and target is not None:
            pairs[(source, target)] = max(pairs[(source, target)], delay)
    latest = {}
    earliest = {}
    limited = set()
    # Ends moved to meet a pinned port, which the paths through their unit no longer move
    tied = set()

    def share_through():
        moved = False
        for (source, target), delay in sorted(pairs.items(), key=str):
            if source in pinned or target in pinned or source in tied or target in tied:
                continue
            far_in = bounds[source][0]
            far_out = period - bounds[target][1]
            inside = due[target] - due[source]
            slack = period - far_in - delay - far_out
            if slack < MINIMUM_SLACK:
                short.update((source, target))
            if inside >= delay + slack / 3:
                continue
            cap = int(math.floor((far_in + slack / 3) / STEP)) * STEP
            floor = period - int(math.floor((far_out + slack / 3) / STEP)) * STEP
            if (source, target) not in limited:
                limited.add((source, target))
                latest[source] = min(latest.get(source, cap), cap)
                earliest[target] = max(earliest.get(target, floor), floor)
            if due[source] > latest[source] or due[target] < earliest[target]:
                due[source] = min(due[source], latest[source])
                due[target] = max(due[target], earliest[target])
                listed.update((source, target))
                moved = True
        return moved

    # Two ends of one net
    #
    # The driver's far side is the receiver's near side, and the other way
    # round, so both ends see the same paths. Where either end is listed, the
    # driver must be due no later than the receiver expects. We move both to
    # the middle of the times that fit both ends, within the limits set for
    # paths straight through a unit, which keeps the halving of the rule for a
    # single net, and only ever make a driver earlier or a receiver later, so
    # every change also helps the other nets of that group.
    def share_links():
        moved = False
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
                if driver in pinned and receiver in pinned:
                    continue
                if driver in pinned or receiver in pinned:
                    if driver in pinned:
                        due[receiver] = due[driver]
                        tied.add(receiver)
                    else:
                        due[driver] = due[receiver]
                        tied.add(driver)
                    listed.update((driver, receiver))
                    changed = True
                    moved = True
                    continue
                low = max(bounds[driver][0], bounds[receiver][0])
                high = min(bounds[driver][1], bounds[receiver][1])
                if high - low < MINIMUM_SLACK:
                    short.update((driver, receiver))
                target = round_step((low + high) / 2)
                if driver in earliest and receiver in latest \
                        and earliest[driver] > latest[receiver]:
                    # Two units in a row each want a third of one path: they share it
                    middle = round_step((earliest[driver] + latest[receiver]) / 2)
                    earliest[driver] = latest[receiver] = middle
                if driver in earliest:
                    target = max(target, earliest[driver])
                if receiver in latest:
                    target = min(target, latest[receiver])
                due[driver] = min(due[driver], target)
                due[receiver] = max(due[receiver], target)
                listed.update((driver, receiver))
                changed = True
                moved = True
        return moved

    for _ in range(100):
        if not (share_through() | share_links()):
            break
    else:
        sys.exit("derive_budgets: the budgets of nets and of paths through units did not settle")

    for (source, target), delay in pairs.items():
        if due[target] - due[source] < delay:
            short.update((source, target))
    for driver_pin, receiver_pin in links:
        if driver_pin in pins and receiver_pin in pins:
            driver, receiver = group_of[pins[driver_pin]], group_of[pins[receiver_pin]]
            if (driver in listed or receiver in listed) and due[driver] > due[receiver]:
                short.update((driver, receiver))
    for name in listed:
        if not bounds[name][0] <= due[name] <= bounds[name][1]:
            short.add(name)

    budgets = {}
    for name in listed - pinned:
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


def read_table(path):
    """Entries and source commit of a table that this script wrote."""
    text = path.read_text()
    commit = re.search(r"of commit (\w+)", text.splitlines()[0])
    if not commit:
        sys.exit(f"derive_budgets: {path} does not name its commit")
    rows = []
    for number, line in enumerate(text.splitlines(), 1):
        entry = re.match(r"^  \{(\S+) (input|output) (\S+) (\S+) (\S+) (\d+)\}$", line)
        if entry:
            module, direction, bus, first, last, budget = entry.groups()
            rows.append((module, direction, bus, first, last, int(budget)))
        elif line.startswith("  {"):
            sys.exit(f"derive_budgets: {path}:{number}: unparsed line: {line}")
    return {"commit": commit.group(1), "rows": rows}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", type=Path, help="units.rpt of make synth, with its link lines")
    parser.add_argument("--commit", required=True, help="commit of the synthesized netlist")
    parser.add_argument("--output", type=Path, default=ROOT / "syn" / "budgets.tcl")
    parser.add_argument("--keep", type=Path,
                        help="earlier table whose entries stay for every module not in --modules")
    parser.add_argument("--modules", default="",
                        help="comma-separated modules whose entries are derived again (with --keep)")
    args = parser.parse_args()
    derived_modules = {name for name in args.modules.split(",") if name}
    if bool(args.keep) != bool(derived_modules):
        sys.exit("derive_budgets: --keep and --modules go together")

    (budget_in, budget_out, period), sides, pins, links, through = read_report(args.report)
    fixed = {}
    if args.keep:
        kept = read_table(args.keep)
        for module in {key[0] for key in sides} - derived_modules:
            fixed[module] = {}
        for module, direction, bus, first, last, budget in kept["rows"]:
            if module in fixed:
                indices = [None] if first == "-" else range(int(first), int(last) + 1)
                for index in indices:
                    fixed[module][((module, direction, bus), index)] = budget
    budgets, short = derive(sides, links, pins, through,
                            {"input": budget_in, "output": budget_out}, period, fixed)
    rows = table_rows(budgets)
    source = f"units.rpt of the netlist of commit {args.commit}"
    if args.keep:
        rows = sorted([row for row in rows if row[0] in derived_modules] +
                      [row for row in kept["rows"] if row[0] not in derived_modules],
                      key=lambda row: (row[0], row[1], row[2],
                                             -1 if str(row[3]) == "-" else int(row[3])))
        source = (f"{source} for {', '.join(sorted(derived_modules))}, and from the table of "
                  f"{kept['commit']} for every other module")

    lines = [
        f"# Generated by scripts/derive_budgets.py from {source}, do not edit",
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
