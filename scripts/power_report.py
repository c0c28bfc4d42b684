#!/usr/bin/env python3
"""Reads the OpenSTA power reports of make power and checks the two occupancy ratios."""
import os
import re
import sys

CASES = [
    ("encoder_full", "encoder, full occupancy"),
    ("encoder_5pct", "encoder, 5% occupancy"),
    ("threshold_full", "zero suppression, full occupancy"),
]
RATIOS = [
    ("encoder 5% / encoder full", "encoder_5pct", "encoder_full", 0.45),
    ("zero suppression / encoder, full", "threshold_full", "encoder_full", 0.30),
]
MIN_ANNOTATED = 0.5
NUMBER = r"([-+]?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
TOTAL = re.compile(r"^Total\s+%s\s+%s\s+%s\s+%s\s" % ((NUMBER,) * 4))
INSTANCE = re.compile(r"^\s*%s\s+%s\s+%s\s+%s\s+(\S+)\s*$" % ((NUMBER,) * 4))
ANNOTATION = re.compile(r"^\s*(vcd|unannotated)\s+(\d+)\s*$")


class ReportError(Exception):
    pass


def unit_of(instance):
    # a flattened child keeps its path in the instance name (u_link_rx.g_lane[0].u_lane)
    name = instance.replace("\\", "")
    return re.split(r"[./]", name)[0] if name.startswith("u_") else "top-level cells"


def parse(path):
    if not os.path.isfile(path):
        raise ReportError("%s is missing" % path)
    with open(path) as f:
        lines = f.read().splitlines()
    if "== total" not in lines or "== units" not in lines or "== end" not in lines:
        raise ReportError("%s is incomplete" % path)
    total_at, units_at, end_at = lines.index("== total"), lines.index("== units"), lines.index("== end")

    annotation = {}
    for line in lines[:total_at]:
        match = ANNOTATION.match(line)
        if match:
            annotation[match.group(1)] = int(match.group(2))
    if annotation.get("vcd", 0) == 0 or "unannotated" not in annotation:
        raise ReportError("%s: no pin activity was annotated from the VCD" % path)
    # a VCD whose scopes do not match the netlist leaves most pins on default activity
    share = annotation["vcd"] / float(annotation["vcd"] + annotation["unannotated"])
    if share < MIN_ANNOTATED:
        raise ReportError("%s: only %.1f%% of the pins were annotated from the VCD" % (path, 100 * share))

    total = None
    for line in lines[total_at:units_at]:
        match = TOTAL.match(line)
        if match:
            total = float(match.group(4))
    if total is None or total <= 0:
        raise ReportError("%s: no total power" % path)

    units = {}
    rows = 0
    for line in lines[units_at + 1:end_at]:
        match = INSTANCE.match(line)
        if match:
            unit = unit_of(match.group(5))
            units[unit] = units.get(unit, 0.0) + float(match.group(4))
            rows += 1
        elif line.strip() and not re.match(r"^\s*(Internal|Power|-+)", line.strip()):
            raise ReportError("%s: unparsed line in the unit breakdown: %s" % (path, line.strip()))
    if rows == 0:
        raise ReportError("%s: empty unit breakdown" % path)
    if abs(sum(units.values()) - total) > 0.02 * total:
        raise ReportError("%s: units add up to %.4g W, total is %.4g W" % (path, sum(units.values()), total))
    return {"total": total, "units": units, "annotation": annotation}


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "build/power"
    reports, problems = {}, []
    for name, _ in CASES:
        try:
            reports[name] = parse(os.path.join(folder, name + ".rpt"))
        except ReportError as error:
            problems.append(str(error))

    print("%-34s %12s %12s" % ("window", "power (mW)", "annotated"))
    for name, title in CASES:
        if name not in reports:
            print("%-34s %12s %12s" % (title, "not measured", ""))
            continue
        report = reports[name]
        pins = report["annotation"]["vcd"]
        share = pins / float(pins + report["annotation"]["unannotated"])
        print("%-34s %12.3f %11.1f%%" % (title, report["total"] * 1e3, 100 * share))

    print()
    missed = []
    for title, numerator, denominator, target in RATIOS:
        if numerator not in reports or denominator not in reports:
            print("%-34s %12s  target at most %.0f%%" % (title, "not measured", 100 * target))
            continue
        ratio = reports[numerator]["total"] / reports[denominator]["total"]
        verdict = "met" if ratio <= target else "MISSED"
        if ratio > target:
            missed.append(title)
        print("%-34s %11.1f%%  target at most %.0f%%, %s" % (title, 100 * ratio, 100 * target, verdict))

    if reports:
        print()
        names = [name for name, _ in CASES if name in reports]
        units = []
        for name in names:
            units += sorted((u for u in reports[name]["units"] if u not in units),
                            key=lambda u: -reports[name]["units"][u])
        print("%-34s" % "unit (mW)" + "".join("%16s" % name for name in names))
        for unit in units:
            print("%-34s" % unit + "".join("%16.3f" % (reports[name]["units"].get(unit, 0.0) * 1e3)
                                           for name in names))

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
