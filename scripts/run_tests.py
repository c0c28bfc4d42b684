#!/usr/bin/env python3
"""Builds and runs the unit and top-level testbenches with Verilator."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "test")
TIMEOUT = 900
VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "-j", "4",
    "lint/verilator.vlt", "-f", "rtl/sae.f",
]
SEED = ["+verilator+seed+1", "+verilator+rand+reset+2"]


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [l.strip() for l in f if l.strip() and not l.lstrip().startswith("#")]


def unit_runs():
    """dv/unit/<unit>/tb.f, with optional runs.txt lines 'name | build args | run args'."""
    runs = []
    unit_dir = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_dir)) if os.path.isdir(unit_dir) else []:
        tb_f = os.path.join("dv", "unit", unit, "tb.f")
        if not os.path.exists(os.path.join(ROOT, tb_f)):
            continue
        lines = read_lines(os.path.join(ROOT, "dv", "unit", unit, "runs.txt")) or [unit + " | | "]
        for line in lines:
            name, build_args, run_args = (part.strip() for part in (line.split("|") + ["", ""])[:3])
            runs.append({
                "name": "unit." + name,
                "build_key": "unit." + unit + "." + "_".join(build_args.split()),
                "build": ["--top-module", "tb_" + unit, "-f", tb_f] + build_args.split(),
                "top": "tb_" + unit,
                "args": run_args.split(),
            })
    return runs


def top_runs(full):
    """dv/tb/tests.txt lines: name channels latent [plusargs...]; lines of the full set start with 'full:'."""
    runs = []
    extra = read_lines(os.path.join(ROOT, "dv", "tb", "c_files.txt"))
    for line in read_lines(os.path.join(ROOT, "dv", "tb", "tests.txt")):
        if line.startswith("full:"):
            if not full:
                continue
            line = line[len("full:"):].strip()
        fields = line.split()
        name, channels, latent, plusargs = fields[0], fields[1], fields[2], fields[3:]
        runs.append({
            "name": "top." + name,
            "build_key": "top.%s_%s" % (channels, latent),
            "build": ["--top-module", "tb_top", "-GCHANNELS=" + channels, "-GLATENT=" + latent,
                      "-f", "dv/tb/tb.f", "-CFLAGS", "-O2"] + extra,
            "top": "tb_top",
            "args": plusargs,
        })
        if name.startswith("upset"):
            upset_build(runs[-1], channels, latent)
    return runs


def upset_build(spec, channels, latent):
    """Upset runs write design state through VPI, on a build whose targets are listed at build time."""
    key = "top.upset_%s_%s" % (channels, latent)
    mdir = os.path.join(BUILD, key)
    spec["build_key"] = key
    spec["build"] += ["--vpi", "dv/upset/upset.vlt", os.path.join(mdir, "upset_datapath.vlt")]
    spec["prepare"] = [sys.executable, "dv/upset/gen_targets.py", channels, latent, mdir]
    spec["args"] = spec["args"] + ["+upset_targets=" + os.path.join(mdir, "upset_targets.txt")]
    for arg in spec["args"]:
        if arg.startswith("+timeout="):
            spec["timeout"] = int(arg[len("+timeout="):])


def build(key, args, log, prepare=None):
    mdir = os.path.join(BUILD, key)
    cmd = VERILATOR + ["-Mdir", mdir] + args
    with open(log, "w") as f:
        if prepare:
            f.write(" ".join(prepare) + "\n")
            f.flush()
            if subprocess.call(prepare, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT) != 0:
                return False, mdir
        f.write(" ".join(cmd) + "\n")
        f.flush()
        rc = subprocess.call(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    return rc == 0, mdir


def run(run_spec, mdir, log):
    cmd = [os.path.join(mdir, "V" + run_spec["top"])] + SEED + run_spec["args"]
    start = time.time()
    try:
        out = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             timeout=run_spec.get("timeout", TIMEOUT), text=True, errors="replace").stdout
        timed_out = False
    except subprocess.TimeoutExpired as e:
        out = (e.stdout or b"").decode(errors="replace") if isinstance(e.stdout, bytes) else (e.stdout or "")
        timed_out = True
    with open(log, "w") as f:
        f.write(" ".join(cmd) + "\n" + out)
    passed = not timed_out and "RESULT: PASS" in out and "RESULT: FAIL" not in out
    return passed, time.time() - start, ("time-out" if timed_out else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--only", default="", help="run name, or a substring of the names to keep")
    opts = parser.parse_args()

    os.makedirs(os.path.join(BUILD, "logs"), exist_ok=True)
    runs = unit_runs() + top_runs(opts.full)
    exact = [r for r in runs if r["name"] == opts.only]
    runs = exact or [r for r in runs if opts.only in r["name"]]
    known = {}
    for line in read_lines(os.path.join(ROOT, "dv", "known_issues.txt")):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    if not runs:
        print("no test found")
        print("0 passed, 1 failed")
        return 1

    builds = {}
    prepares = {}
    for r in runs:
        builds.setdefault(r["build_key"], r["build"])
        if "prepare" in r:
            prepares[r["build_key"]] = r["prepare"]
    workers = max(1, opts.jobs // 4)
    built = {}
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = {pool.submit(build, key, args, os.path.join(BUILD, "logs", key + ".build.log"),
                               prepares.get(key)): key
                   for key, args in builds.items()}
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            built[key] = future.result()
            print("build %-40s %s" % (key, "ok" if built[key][0] else "FAILED"), flush=True)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = {}
        for r in runs:
            ok, mdir = built[r["build_key"]]
            if not ok:
                results[r["name"]] = (False, 0.0, "build failed")
                continue
            log = os.path.join(BUILD, "logs", r["name"] + ".log")
            futures[pool.submit(run, r, mdir, log)] = r["name"]
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    passed = failed = known_failed = 0
    for r in runs:
        ok, seconds, note = results[r["name"]]
        if ok:
            passed += 1
            state = "PASS" + (" (listed as a known issue, now passes)" if r["name"] in known else "")
        elif r["name"] in known:
            known_failed += 1
            state = "FAIL (known issue: %s)" % known[r["name"]]
        else:
            failed += 1
            state = "FAIL" + (" (%s)" % note if note else "")
        print("%-44s %-6s %6.1f s" % (r["name"], state, seconds))
        if not ok:
            print("    log: build/test/logs/%s.log" % r["name"])

    for name in known:
        if not opts.only and name not in results:
            print("known issue %s names no test in this run" % name)
    if known_failed:
        print("%d listed known issues failed as listed" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
