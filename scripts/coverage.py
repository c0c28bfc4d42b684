#!/usr/bin/env python3
"""Merges the coverage files of make test and checks the RTL figures and cover points."""
import glob
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RUN_DIR = os.path.join(ROOT, "build", "test", "coverage")
OUT = os.path.join(ROOT, "build", "coverage")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
POINT_FILES = os.path.join(ROOT, "dv", "coverage", "*.sv")
TARGET = 90.0


def read_lines(path):
    with open(path) as f:
        return [l.rstrip("\n") for l in f if l.strip() and not l.startswith("#")]


def parse(path):
    """Coverage file lines C '<key>\\2<value>\\1...' count, as (fields, count)."""
    points = []
    with open(path, errors="replace") as f:
        for line in f:
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ValueError("%s: unreadable line %r" % (path, line[:80]))
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            points.append((fields, int(match.group(2))))
    return points


def load_exclusions(errors):
    excluded = {}
    for line in read_lines(EXCLUSIONS) if os.path.exists(EXCLUSIONS) else []:
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 3 or not parts[2]:
            errors.append("exclusion without location, text and reason: %s" % line)
            continue
        location, text, reason = parts
        path, _, number = location.partition(":")
        source = os.path.join(ROOT, path)
        lines = open(source).read().split("\n") if os.path.exists(source) else []
        if not number.isdigit() or int(number) > len(lines) or text not in lines[int(number) - 1]:
            errors.append("exclusion %s no longer matches its source line" % location)
            continue
        excluded[(path, number)] = reason
    return excluded


def main():
    errors = []
    if not shutil.which("verilator_coverage"):
        print("coverage: verilator_coverage is not installed")
        return 1
    manifest = os.path.join(RUN_DIR, "runs.txt")
    if not os.path.exists(manifest):
        print("coverage: no coverage files, run make test first")
        return 1
    known = {l.split()[0] for l in read_lines(os.path.join(ROOT, "dv", "known_issues.txt"))}
    files = []
    for name in read_lines(manifest):
        path = os.path.join(RUN_DIR, name + ".dat")
        if os.path.exists(path):
            files.append(path)
        elif name in known:
            print("coverage: %s wrote no coverage file (listed known issue)" % name)
        else:
            errors.append("%s wrote no coverage file" % name)
    if not files:
        print("coverage: no coverage file to merge")
        return 1

    # Merge, then an lcov file and annotated sources for reading
    os.makedirs(OUT, exist_ok=True)
    merged = os.path.join(OUT, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(OUT, "merged.info"), merged],
                   check=True, stdout=subprocess.DEVNULL)
    shutil.rmtree(os.path.join(OUT, "annotated"), ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(OUT, "annotated"), merged],
                   check=True, stdout=subprocess.DEVNULL)

    # Lines and branches of rtl/, summed over instances, builds and runs
    excluded = load_exclusions(errors)
    used_exclusions = set()
    lines = {}
    branches = {}
    covers = {}
    for fields, count in parse(merged):
        path, kind, number = fields.get("f", ""), fields.get("t", ""), fields.get("l", "")
        if kind == "user":
            name = fields.get("o", "")
            covers[name] = covers.get(name, 0) + count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if (path, number) in excluded:
            used_exclusions.add((path, number))
            continue
        lines.setdefault(path, {})
        lines[path][number] = lines[path].get(number, 0) + count
        if kind == "branch" or fields.get("o") == "case":
            key = (number, fields.get("n", ""), fields.get("o", ""))
            branches.setdefault(path, {})
            branches[path][key] = branches[path].get(key, 0) + count
    for location in sorted(set(excluded) - used_exclusions):
        errors.append("exclusion %s:%s matches no coverage point" % location)
    if not lines:
        errors.append("no line coverage of rtl/ in the coverage files")

    def figure(table):
        total = sum(len(t) for t in table.values())
        hit = sum(1 for t in table.values() for c in t.values() if c > 0)
        return hit, total, 100.0 * hit / total if total else 0.0

    print("%-44s %16s %16s" % ("file", "lines", "branches"))
    for path in sorted(lines):
        line_hit, line_total, line_pct = figure({path: lines[path]})
        branch_hit, branch_total, branch_pct = figure({path: branches.get(path, {})})
        low = line_pct < TARGET or (branch_total and branch_pct < TARGET)
        print("%-44s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%%s" % (
            path, line_hit, line_total, line_pct, branch_hit, branch_total,
            branch_pct if branch_total else 100.0, "  below 90%" if low else ""))
    line_hit, line_total, line_pct = figure(lines)
    branch_hit, branch_total, branch_pct = figure(branches)
    print("%-44s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%" % ("rtl/ overall", line_hit, line_total, line_pct,
                                                       branch_hit, branch_total, branch_pct))
    print("%d exclusions in dv/coverage/exclusions.txt" % len(excluded))
    if line_pct < TARGET:
        errors.append("line coverage %.1f%% is below %.0f%%" % (line_pct, TARGET))
    if branch_pct < TARGET:
        errors.append("branch coverage %.1f%% is below %.0f%%" % (branch_pct, TARGET))

    # Every cover property of dv/coverage must be hit
    declared = []
    for path in sorted(glob.glob(POINT_FILES)):
        declared += re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", open(path).read(), re.M)
    if not declared:
        errors.append("no cover property found in dv/coverage")
    missed = 0
    for name in declared:
        if name not in covers:
            errors.append("cover point %s is not in the coverage data" % name)
            missed += 1
        elif covers[name] == 0:
            errors.append("cover point %s missed" % name)
            missed += 1
        print("cover %-36s %s" % (name, "hit %d" % covers[name] if covers.get(name) else "MISSED"))
    print("%d of %d cover points hit" % (len(declared) - missed, len(declared)))

    for error in errors:
        print("coverage: " + error)
    print("%d passed, %d failed" % (0 if errors else 1, len(errors)))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
