#!/usr/bin/env python3
"""Summary and pass/fail of the layout runs of scripts/pnr.sh."""

import argparse
import json
import re
import sys
from pathlib import Path

STAGE_LOGS = [
    "1_1_yosys_canonicalize", "1_2_yosys", "1_synth",
    "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized", "3_5_place_dp",
    "4_1_cts", "5_1_grt", "5_2_route", "5_3_fillcell", "6_1_fill", "6_1_merge", "6_report",
]

ELAPSED = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. "
    r"CPU time: user \S+ sys \S+ \(\d+%\)\. Peak memory: (\d+)KB\.$")
SLACK = re.compile(r"slack (\w+) (setup|hold) worst (-?\d+\.\d+) total (-?\d+\.\d+)$")
ROUTED = re.compile(r"routed ([01])$")
UNROUTED = re.compile(r"unrouted (\d+) of (\d+)$")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$", re.MULTILINE)
DRC_HEAD = re.compile(r"\s*violation type: \S")
DRC_DETAIL = re.compile(r"\s+(srcs: |bbox = \(.*\) on Layer \S+$)")

SETTINGS = Path(__file__).resolve().parent.parent / "syn" / "pnr"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"unparsed {path}: {error}") from error
    values = {}
    for key in keys:
        value = metrics.get(key)
        if not isinstance(value, (int, float)):
            raise ReportError(f"{path}: no numeric {key}")
        values[key] = value
    return values


def run_cost(log_dir):
    seconds = 0.0
    peak_kb = 0
    for stage in STAGE_LOGS:
        path = log_dir / f"{stage}.log"
        lines = [line for line in read_text(path).splitlines() if line.startswith("Elapsed time:")]
        if len(lines) != 1:
            raise ReportError(f"{path}: {len(lines)} 'Elapsed time' lines, expected one")
        match = ELAPSED.match(lines[0])
        if not match:
            raise ReportError(f"{path}: unparsed line: {lines[0]}")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def synth_cells(path, top):
    # A hierarchical netlist has its total, submodules included, in the
    # design hierarchy table. A flat one has it under the top module heading.
    text = read_text(path)
    if "=== design hierarchy ===" in text:
        table = text.split("=== design hierarchy ===", 1)[1]
        match = re.search(rf"^\s*(\d+)\s+\S+\s+{re.escape(top)}$", table, re.MULTILINE)
    else:
        section = text.split(f"=== {top} ===", 1)
        match = SYNTH_CELLS.search(section[1]) if len(section) == 2 else None
    if not match:
        raise ReportError(f"{path}: no cell count for {top}")
    return int(match.group(1))


def corner_slack(path):
    slack = {}
    routed = None
    unrouted = None
    for line in read_text(path).splitlines():
        match = SLACK.match(line)
        if match:
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
            continue
        match = ROUTED.match(line)
        if match:
            routed = match.group(1) == "1"
            continue
        match = UNROUTED.match(line)
        if match:
            unrouted = int(match.group(1))
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    for key in [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]:
        if key not in slack:
            raise ReportError(f"{path}: no {key[1]} slack at {key[0]}")
    if routed is None or unrouted is None:
        raise ReportError(f"{path}: no routing state")
    if routed != (unrouted == 0):
        raise ReportError(f"{path}: {unrouted} unrouted nets, but routed {int(routed)}")
    return slack, unrouted


def drc_count(path):
    count = 0
    for line in read_text(path).splitlines():
        if DRC_HEAD.match(line):
            count += 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def unit_result(work, unit, period):
    log_dirs = list((work / unit / "logs").glob("*/*/base"))
    if len(log_dirs) != 1:
        raise ReportError(f"{work / unit}: expected one flow log folder, found {len(log_dirs)}")
    log_dir = log_dirs[0]
    platform, nickname = log_dir.parts[-3], log_dir.parts[-2]
    report_dir = work / unit / "reports" / platform / nickname / "base"
    result_dir = work / unit / "results" / platform / nickname / "base"

    clock = read_text(result_dir / "clock_period.txt").strip()
    try:
        clock = float(clock)
    except ValueError as error:
        raise ReportError(f"{result_dir / 'clock_period.txt'}: unparsed line: {clock}") from error

    settings = SETTINGS / f"{unit}.mk"
    match = re.search(r"^export DESIGN_NAME = (\w+)$", read_text(settings), re.MULTILINE)
    if not match:
        raise ReportError(f"{settings}: no DESIGN_NAME")
    design = match.group(1)
    if not (result_dir / "6_final.v").is_file():
        raise ReportError(f"missing {result_dir / '6_final.v'}")

    finish = read_metrics(log_dir / "6_report.json", [
        "finish__design__instance__area__stdcell",
        "finish__design__instance__utilization",
        "finish__timing__setup__ws",
        "finish__timing__hold__ws",
    ])
    route = read_metrics(log_dir / "5_2_route.json", ["detailedroute__route__drc_errors"])
    slack, unrouted = corner_slack(report_dir / "6_corner_slack.rpt")
    drc = drc_count(report_dir / "5_route_drc.rpt")
    seconds, peak_kb = run_cost(log_dir)
    commit = read_text(work / unit / "commit.txt").strip()
    if not re.fullmatch(r"[0-9a-f]{7,40}\+?", commit):
        raise ReportError(f"{work / unit / 'commit.txt'}: unparsed line: {commit}")

    failures = []
    if clock != period:
        failures.append(f"clock period {clock:g} ps, expected {period:g} ps")
    if drc != route["detailedroute__route__drc_errors"]:
        failures.append(f"DRC report lists {drc}, route metrics give "
                        f"{route['detailedroute__route__drc_errors']}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    for (corner, check), (worst, _) in sorted(slack.items()):
        if worst < 0:
            failures.append(f"negative {check} slack at {corner} ({worst:.1f} ps)")
    for key in ["finish__timing__setup__ws", "finish__timing__hold__ws"]:
        if finish[key] < 0:
            failures.append(f"{key} = {finish[key]:.1f} ps")

    return {
        "unit": unit,
        "design": design,
        "cells": synth_cells(report_dir / "synth_stat.txt", design),
        "area": finish["finish__design__instance__area__stdcell"],
        "util": 100 * finish["finish__design__instance__utilization"],
        "wc_wns": slack[("WC", "setup")][0],
        "wc_tns": slack[("WC", "setup")][1],
        "bc_hold": slack[("BC", "hold")][0],
        "wc_hold": slack[("WC", "hold")][0],
        "bc_setup": slack[("BC", "setup")][0],
        "drc": drc,
        "unrouted": unrouted,
        "minutes": seconds / 60,
        "memory": peak_kb / 1024 / 1024,
        "commit": commit,
        "failures": failures,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, default=Path("build/pnr"))
    parser.add_argument("--period", type=float, default=2500.0, help="clock period in ps")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "top", "cells", "area um2", "util %", "WC WNS ps", "WC TNS ps",
              "BC hold ps", "WC hold ps", "BC setup ps", "DRC", "unrouted", "run min",
              "peak GB", "commit", "result")
    rows = []
    status = 0
    for unit in args.units:
        try:
            result = unit_result(args.work, unit, args.period)
        except ReportError as error:
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("FAIL",))
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            status = 1
            continue
        for failure in result["failures"]:
            print(f"pnr_report: {unit}: {failure}", file=sys.stderr)
        if result["failures"]:
            status = 1
        rows.append((
            unit, result["design"], f"{result['cells']:,}", f"{result['area']:,.0f}",
            f"{result['util']:.1f}", f"{result['wc_wns']:.1f}", f"{result['wc_tns']:.1f}",
            f"{result['bc_hold']:.1f}", f"{result['wc_hold']:.1f}", f"{result['bc_setup']:.1f}",
            str(result["drc"]), str(result["unrouted"]), f"{result['minutes']:.0f}", f"{result['memory']:.1f}",
            result["commit"], "FAIL" if result["failures"] else "pass"))

    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main())
