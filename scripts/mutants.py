#!/usr/bin/env python3
"""Draws and runs one-line RTL mutants (deliberate test bugs) listed in dv/mutants/mutants.tsv."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.txt")
MAX_WAIVERS = 2
HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL,\n"
          "# never to the product, and the test that must catch it. Rows of kind control or\n"
          "# data were drawn by the draw command. Rows of kind hand were written by hand and\n"
          "# do not count among the drawn mutants.\n"
          "id\tunit\tkind\tfile\tline\told\tnew\ttest\n")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"(?<![|&])\|(?![|])", "&"),
    (r"(?<![|&])&(?![&])", "|"),
    (r"!(?!=)", ""),
]
CONTROL_WORDS = re.compile(r"state|valid|ready|pending|count|ptr|pointer|lock|en\b|_en\b|first|last|"
                           r"phase|seq|swap|bank|busy|full|empty|hunt|align|we\b", re.I)
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|a_|c_|input|output|parameter|localparam|typedef|"
                  r"module|endmodule|import|logic|\$)")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as f:
            for line in f:
                if line.startswith("#") or line.startswith("id\t") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                rows.append(dict(zip(["id", "unit", "kind", "file", "line", "old", "new", "test"], fields)))
    return rows


def write_table(rows):
    with open(TABLE, "w") as f:
        f.write(HEADER)
        for r in rows:
            f.write("\t".join(r[k] for k in ["id", "unit", "kind", "file", "line", "old", "new", "test"]) + "\n")


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def in_assertion_block(lines, index):
    depth = 0
    for line in lines[:index]:
        if re.match(r"\s*`ifndef SYNTHESIS|\s*`ifdef FORMAL", line):
            depth += 1
        elif re.match(r"\s*`endif", line) and depth:
            depth -= 1
    return depth > 0


def draw(opts):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    candidates = []
    for path in sorted(opts.files):
        rel = os.path.relpath(path, ROOT)
        with open(path) as f:
            lines = f.read().split("\n")
        for index, text in enumerate(lines):
            if SKIP.match(text) or in_assertion_block(lines, index) or (rel, str(index + 1)) in taken:
                continue
            new = mutate(text)
            if new is not None and new != text:
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                candidates.append((rel, index + 1, text, new, kind))
    picked = []
    for kind, count in (("control", opts.control), ("data", opts.count - opts.control)):
        pool = [c for c in candidates if c[4] == kind]
        text = "\n".join("%s:%d" % (c[0], c[1]) for c in pool) + "\n"
        seed_file = os.path.join(ROOT, "build", "mutant_seed")
        os.makedirs(os.path.dirname(seed_file), exist_ok=True)
        with open(seed_file, "wb") as f:
            f.write((opts.seed * 1000).encode())
        out = subprocess.run(["shuf", "-n", str(count), "--random-source=" + seed_file],
                             input=text, capture_output=True, text=True, check=True).stdout.split()
        for key in out:
            picked.extend(c for c in pool if "%s:%d" % (c[0], c[1]) == key)
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for rel, line, text, new, kind in picked:
        rows.append({"id": "M%02d" % next_id, "unit": opts.unit, "kind": kind, "file": rel, "line": str(line),
                     "old": text.strip(), "new": new.strip(), "test": opts.test})
        next_id += 1
    write_table(rows)
    print("drew %d rows for %s" % (len(picked), opts.unit))


def run_one(row, jobserver):
    work = os.path.join(WORK, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "lint", "scripts"]:
        shutil.copytree(os.path.join(ROOT, item), os.path.join(work, item))
    path = os.path.join(work, row["file"])
    with open(path) as f:
        lines = f.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))

    # Every copy shares the compiler cache of the main tree, so the Verilator
    # runtime and unchanged files compile once
    env = dict(os.environ, CCACHE_DIR=os.path.join(ROOT, "build", "ccache"))
    proc = subprocess.run([sys.executable, "scripts/run_tests.py", "--quick",
                           "--jobserver", "%d,%d" % jobserver, "--only", row["test"]],
                          cwd=work, capture_output=True, text=True, env=env, pass_fds=jobserver)
    out = proc.stdout
    with open(os.path.join(WORK, row["id"] + ".log"), "w") as f:
        f.write(out + proc.stderr)
    run_log = os.path.join(work, "build", "test-quick", "logs", row["test"] + ".log")
    if os.path.exists(run_log):
        shutil.copy(run_log, os.path.join(WORK, row["id"] + ".run.log"))
    shutil.rmtree(work, ignore_errors=True)
    if "FAILED" in out and "build " in out:
        return row, "no build"
    if "time-out" in out:
        return row, "survived (time-out)"

    # A test name that matches no run also ends in "0 passed, 1 failed", so the
    # catching test must show its own FAIL line
    caught = re.search(r"^%s\s+FAIL" % re.escape(row["test"]), out, re.M)
    if caught and re.search(r"^0 passed, 1 failed$", out, re.M):
        return row, "killed"
    if re.search(r"^1 passed, 0 failed$", out, re.M):
        return row, "survived"
    return row, "no result"


def run(opts):
    rows = [r for r in read_table() if not opts.ids or r["id"] in opts.ids.split(",")]
    if not rows:
        print("no mutant in the table")
        print("0 passed, 1 failed")
        return 1
    # One token per core, shared by the builds and runs of every mutant copy
    jobs = max(1, opts.jobs)
    jobserver = os.pipe()
    os.write(jobserver[1], b"+" * jobs)

    results = []
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for row, verdict in pool.map(lambda row: run_one(row, jobserver), rows):
            results.append((row, verdict))
            print("%s %-8s %-44s %s" % (row["id"], row["unit"], row["test"], verdict), flush=True)
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as f:
            for line in f:
                if line.strip() and not line.startswith("#"):
                    key, _, reason = line.strip().partition(" ")
                    waivers[key] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        print("more than %d waived mutants" % MAX_WAIVERS)
        return 1
    killed = waived = 0
    for row, verdict in results:
        if verdict == "killed":
            killed += 1
        elif verdict.startswith("survived") and row["id"] in waivers:
            waived += 1
            print("%s waived: %s" % (row["id"], waivers[row["id"]]))
    bad = len(results) - killed - waived
    print("%d passed, %d failed" % (killed + waived, bad))
    return 0 if bad == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--unit", required=True)
    d.add_argument("--test", required=True)
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--control", type=int, required=True)
    d.add_argument("--seed", default="sigtuna")
    d.add_argument("files", nargs="+")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=os.cpu_count())
    r.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    opts = parser.parse_args()
    if opts.cmd == "draw":
        draw(opts)
        return 0
    return run(opts)


if __name__ == "__main__":
    sys.exit(main())
