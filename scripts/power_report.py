#!/usr/bin/env python3
"""Read the OpenSTA power reports of make power, break them down and check the two ratios."""
import argparse
import gzip
import os
import re
import sys

WINDOWS = [
    ("encoder_full", "encoder, full occupancy"),
    ("encoder_5pct", "encoder, 5% occupancy"),
    ("threshold_full", "zero suppression, full occupancy"),
]
# Recorded with the shower, noise and pile-up mix that the earlier windows used, for occupancy only
MIXED = [
    ("mixed_full", "mixed pattern at 100%"),
    ("mixed_5pct", "mixed pattern at 5%"),
]
RATIOS = [
    ("encoder 5% / encoder full", "encoder_5pct", "encoder_full", 0.45),
    ("zero suppression / encoder, full", "threshold_full", "encoder_full", 0.30),
]
OCCUPANCY_TARGETS = {"encoder_full": 1.0, "encoder_5pct": 0.05, "threshold_full": 1.0}
MIN_ANNOTATED = 0.5
# The cell lines carry six digits, so their sum may differ from the total by rounding only
SUM_TOLERANCE = 0.001
CLOCK_REMOVAL_TOLERANCE = 0.005

NUMBER = r"([-+]?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
TOTAL = re.compile(r"^Total\s+%s\s+%s\s+%s\s+%s\s+[\d.]+%%$" % ((NUMBER,) * 4))
GROUP = re.compile(r"^(Sequential|Combinational|Clock|Macro|Pad)\s+%s\s+%s\s+%s\s+%s\s+[\d.]+%%$"
                   % ((NUMBER,) * 4))
TOTAL_HEADER = re.compile(r"^(Group\s+Internal\s+Switching\s+Leakage\s+Total|Power\s+Power\s+Power\s+Power"
                          r" \(Watts\)|-+|([\d.]+%\s*)+)$")
ANNOTATION = re.compile(r"^\s*(\w+)\s+(\d+)\s*$")
ANNOTATED = re.compile(r"^Annotated \d+ pin activities\.$")
CLOCK_CHECK = re.compile(r"^clock check (drivers|registers) (\d+) %s %s$" % (NUMBER, NUMBER))
CELL = re.compile(r"^(\S+) (\S+) ([01]) (\d+) %s %s %s %s$" % ((NUMBER,) * 4))
OCCUPANCY = re.compile(r"^occupancy: (\d+) crossings, ([\d.]+) of (\d+) channels nonzero$")
SECTIONS = ["== total", "== clock removed", "== cells", "== end"]
PARTS = ["clock", "other", "leakage"]


class ReportError(Exception):
    pass


def read_liberty(paths):
    kinds = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        for chunk in re.split(r"\n\s*cell\s*\(\s*\"?", text)[1:]:
            name = re.match(r"(\w+)", chunk).group(1)
            if re.search(r"\n\s*ff\s*\(", chunk):
                kinds[name] = "flop"
            elif re.search(r"\n\s*latch\s*\(", chunk) or "clock_gating_integrated_cell" in chunk:
                kinds[name] = "latch"
            else:
                kinds[name] = "other"
    if not kinds:
        raise ReportError("no cells in the Liberty files")
    return kinds


def parse(path, kinds):
    if not os.path.isfile(path):
        raise ReportError("%s is missing" % path)
    with open(path) as handle:
        lines = handle.read().splitlines()
    for section in SECTIONS:
        if section not in lines:
            raise ReportError("%s: section '%s' is missing" % (path, section))
    marks = [lines.index(section) for section in SECTIONS]
    if marks != sorted(marks):
        raise ReportError("%s: sections out of order" % path)
    for line in lines:
        if re.match(r"^(Error|power\.tcl:)", line):
            raise ReportError("%s: %s" % (path, line))

    # Activity annotation, ahead of the first section
    annotation = {}
    for line in lines[:marks[0]]:
        match = ANNOTATION.match(line)
        if match:
            annotation[match.group(1)] = int(match.group(2))
        elif line.strip() and not ANNOTATED.match(line) and not re.match(r"^(Warning|Info)\b", line):
            raise ReportError("%s: unparsed line: %s" % (path, line.strip()))
    if annotation.get("vcd", 0) == 0 or "unannotated" not in annotation:
        raise ReportError("%s: no pin activity was annotated from the VCD" % path)
    # a VCD whose scopes do not match the netlist leaves most pins on default activity
    share = annotation["vcd"] / float(sum(annotation.values()))
    if share < MIN_ANNOTATED:
        raise ReportError("%s: only %.1f%% of the pins were annotated from the VCD" % (path, 100 * share))

    total = None
    groups = {}
    for line in lines[marks[0] + 1:marks[1]]:
        match = TOTAL.match(line)
        group = GROUP.match(line)
        if match:
            total = float(match.group(4))
        elif group:
            groups[group.group(1)] = float(group.group(5))
        elif line.strip() and not TOTAL_HEADER.match(line.strip()):
            raise ReportError("%s: unparsed line in the total: %s" % (path, line.strip()))
    if total is None or total <= 0 or len(groups) != 5:
        raise ReportError("%s: no total power" % path)

    removal = [CLOCK_CHECK.match(line) for line in lines[marks[1] + 1:marks[2]] if line.strip()]
    if len(removal) != 1 or removal[0] is None:
        raise ReportError("%s: unparsed clock check after the clock was removed" % path)
    kind, count = removal[0].group(1), int(removal[0].group(2))
    before, after = float(removal[0].group(3)), float(removal[0].group(4))
    if count == 0 or before <= 0:
        raise ReportError("%s: no cell to check the clock removal on" % path)
    if abs(after - before) > CLOCK_REMOVAL_TOLERANCE * before:
        raise ReportError("%s: the power of the clock-checked %s moved from %.4g W to %.4g W when the clock "
                          "was removed" % (path, kind, before, after))

    rows = {}
    clock_split = {"flop": 0.0, "latch": 0.0, "network": 0.0}
    cells = 0
    for line in lines[marks[2] + 1:marks[3]]:
        match = CELL.match(line)
        if not match:
            raise ReportError("%s: unparsed line in the cell groups: %s" % (path, line.strip()))
        row, cell, network, count = match.group(1), match.group(2), match.group(3) == "1", int(match.group(4))
        internal, switching, leakage, clock_pins = (float(match.group(i)) for i in range(5, 9))
        if cell not in kinds:
            raise ReportError("%s: cell type %s is not in the Liberty files" % (path, cell))
        if clock_pins < -1e-3 * max(internal, 1e-12):
            raise ReportError("%s: negative clock-pin power for %s in %s" % (path, cell, row))
        if kinds[cell] == "other" and clock_pins != 0.0:
            raise ReportError("%s: clock-pin power on combinational cell %s in %s" % (path, cell, row))
        if network:
            clock = internal + switching
            clock_split["network"] += clock
        else:
            clock = clock_pins
            if clock_pins:
                clock_split[kinds[cell]] += clock_pins
        parts = rows.setdefault(row, {part: 0.0 for part in PARTS})
        parts["clock"] += clock
        parts["other"] += internal + switching - clock
        parts["leakage"] += leakage
        cells += count
    if not rows:
        raise ReportError("%s: no cell groups" % path)
    summed = sum(sum(parts.values()) for parts in rows.values())
    if abs(summed - total) > SUM_TOLERANCE * total:
        raise ReportError("%s: cells add up to %.6g W, total is %.6g W" % (path, summed, total))
    return {"total": total, "rows": rows, "annotation": share, "cells": cells, "groups": groups,
            "clock_split": clock_split}


def read_occupancy(folder, name):
    path = os.path.join(folder, name + ".occupancy")
    if not os.path.isfile(path):
        raise ReportError("%s is missing" % path)
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    match = OCCUPANCY.match(lines[0]) if len(lines) == 1 else None
    if not match:
        raise ReportError("%s: no single occupancy line" % path)
    crossings, nonzero, channels = int(match.group(1)), float(match.group(2)), int(match.group(3))
    if crossings == 0 or channels == 0:
        raise ReportError("%s: empty window" % path)
    return nonzero / channels


def units_of(report):
    """Unit totals and, for units with kept submodules, their second-level rows."""
    units = {}
    for row, parts in report["rows"].items():
        unit = row.split("/")[0]
        entry = units.setdefault(unit, {"parts": {part: 0.0 for part in PARTS}, "children": {}})
        for part in PARTS:
            entry["parts"][part] += parts[part]
        if "/" in row:
            entry["children"][row] = parts
    return units


def milliwatts(value):
    return "%.3f" % (value * 1e3)


def list_table(title, header, rows):
    lines = [".. list-table:: %s" % title, "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append("   * - %s" % row[0])
        lines += ["     - %s" % cell for cell in row[1:]]
    return lines + [""]


def breakdown(reports, names):
    """Rows (label, per-window parts) in the order of the first window's unit totals."""
    units = {name: units_of(reports[name]) for name in names}
    first = units[names[0]]
    order = sorted(first, key=lambda unit: -sum(first[unit]["parts"].values()))
    order += sorted(unit for name in names for unit in units[name] if unit not in order)
    result = []
    for unit in dict.fromkeys(order):
        label = "``%s``" % unit if unit != "(top)" else "Top-level cells"
        result.append((label, [units[name].get(unit, {"parts": None})["parts"] for name in names], False))
        children = set()
        for name in names:
            children |= set(units[name].get(unit, {"children": {}})["children"])
        if children == {unit + "/(own)"}:
            continue
        first_children = first.get(unit, {"children": {}})["children"]
        for child in sorted(children, key=lambda row: -sum(first_children.get(row, {}).values())):
            own = child.endswith("/(own)")
            child_label = "``%s``, other cells" % unit if own else "``%s``" % child
            result.append((child_label, [units[name].get(unit, {"children": {}})["children"].get(child)
                                         for name in names], True))
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", nargs="?", default="build/power")
    parser.add_argument("--liberty", nargs="+", required=True)
    args = parser.parse_args()

    problems = []
    try:
        kinds = read_liberty(args.liberty)
    except (OSError, ReportError) as error:
        print("power_report: %s" % error)
        print("RESULT: FAIL")
        return 1

    reports, occupancy = {}, {}
    for name, _ in WINDOWS:
        try:
            reports[name] = parse(os.path.join(args.folder, name + ".rpt"), kinds)
        except ReportError as error:
            problems.append(str(error))
    for name, _ in WINDOWS + MIXED:
        try:
            occupancy[name] = read_occupancy(args.folder, name)
        except ReportError as error:
            problems.append(str(error))
    for name, target in OCCUPANCY_TARGETS.items():
        if name in occupancy and abs(occupancy[name] - target) > 0.005:
            problems.append("%s: occupancy %.2f%% instead of %.0f%%" % (name, 100 * occupancy[name], 100 * target))

    print("%-34s %12s %12s %12s" % ("window", "power (mW)", "annotated", "occupancy"))
    for name, title in WINDOWS + MIXED:
        power = milliwatts(reports[name]["total"]) if name in reports else "not measured"
        share = "%.1f%%" % (100 * reports[name]["annotation"]) if name in reports else ""
        occupied = "%.2f%%" % (100 * occupancy[name]) if name in occupancy else "missing"
        if name not in reports and name in dict(MIXED):
            power = "not replayed"
        print("%-34s %12s %12s %12s" % (title, power, share, occupied))

    print()
    missed = []
    for title, numerator, denominator, target in RATIOS:
        if numerator not in reports or denominator not in reports:
            print("%-34s %12s  target at most %.0f%%" % (title, "not measured", 100 * target))
            continue
        ratio = reports[numerator]["total"] / reports[denominator]["total"]
        if ratio > target:
            missed.append(title)
        print("%-34s %11.1f%%  target at most %.0f%%, %s" % (title, 100 * ratio, 100 * target,
                                                           "met" if ratio <= target else "MISSED"))

    names = [name for name, _ in WINDOWS if name in reports]
    if names:
        titles = dict(WINDOWS)
        rst = []
        for name in names:
            split = reports[name]["clock_split"]
            print("\n%s: clock pins of flops %s mW, of latches %s mW, clock-network cells %s mW"
                  % (titles[name], milliwatts(split["flop"]), milliwatts(split["latch"]),
                     milliwatts(split["network"])))
        rows = breakdown(reports, names)
        header = "%-44s" % "unit (mW): clock pins / other / leakage"
        print("\n" + header + "".join("%30s" % name for name in names))
        for label, per_window, child in rows:
            cells = []
            for parts in per_window:
                cells.append("%30s" % ("-" if parts is None else
                                       "/".join(milliwatts(parts[part]) for part in PARTS)))
            print("%-44s" % (("  " if child else "") + label.replace("``", "")) + "".join(cells))

        for name in names:
            table = []
            for label, per_window, child in rows:
                parts = per_window[names.index(name)]
                if parts is None:
                    continue
                table.append([label] + [milliwatts(parts[part]) for part in PARTS]
                             + [milliwatts(sum(parts.values()))])
            split = reports[name]["clock_split"]
            table.append(["Total"] + [milliwatts(sum(parts[part] for parts in reports[name]["rows"].values()))
                                      for part in PARTS] + [milliwatts(reports[name]["total"])])
            rst += list_table("Power of %s (mW)" % titles[name],
                              ["Unit or instance", "Clock pins", "Other switching", "Leakage", "Total"], table)
            rst += list_table("Clock pins of %s (mW)" % titles[name],
                              ["Flops", "Latches", "Clock-network cells"],
                              [[milliwatts(split["flop"]), milliwatts(split["latch"]),
                                milliwatts(split["network"])]])
        with open(os.path.join(args.folder, "breakdown.rst"), "w") as handle:
            handle.write("\n".join(rst))
        print("\npower_report: tables written to %s" % os.path.join(args.folder, "breakdown.rst"))

    for problem in problems:
        print("power_report: %s" % problem)
    if missed:
        print("\npower target missed: %s" % ", ".join(missed))
    if problems or missed:
        print("RESULT: FAIL")
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
