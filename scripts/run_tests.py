#!/usr/bin/env python3
"""Builds and runs the unit and top-level testbenches with Verilator."""
import argparse
import heapq
import json
import os
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "test")
COVERAGE_DIR = os.path.join(BUILD, "coverage")
TIMEOUT = 900
# A run's time-out counts the CPU seconds of its simulation, so a loaded
# machine cannot stop a run that only waits for its core. Wall-clock time is
# bounded at this multiple, for a run that hangs without computing.
WALL_FACTOR = 4
# Verilator otherwise joins the generated C++ into one file per build job, on
# which gcc takes many times longer than on the separate files
VERILATOR = [
    "verilator", "--main", "--exe", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "0",
    "lint/verilator.vlt", "-f", "rtl/sae.f", "-f", "dv/coverage/coverage.f",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
# The testbench's initial process becomes one coroutine of about 100,000 lines
# (8 MB of C++), which gcc compiles many times slower at -O1 than at -O0. Top
# builds compile the file that holds it at -O0 and the rest of the model at -O1,
# which runs the simulation about three times as fast. The coroutines of the
# per-cycle forks stay below 2,000 lines, so their files are optimized.
LARGE_COROUTINE = 20000
SEED = ["+verilator+seed+1", "+verilator+rand+reset+2"]


def read_lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [l.strip() for l in f if l.strip() and not l.lstrip().startswith("#")]


def split_build_flags(words):
    """Words of the form build:<flag> are Verilator flags of the run's own build."""
    flags = [w[len("build:"):] for w in words if w.startswith("build:")]
    return flags, [w for w in words if not w.startswith("build:")]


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
            extra, plusargs = split_build_flags(run_args.split())
            build_args = build_args.split() + extra
            runs.append({
                "name": "unit." + name,
                "kind": "unit",
                "build_key": "unit." + unit + "." + "_".join(build_args),
                "build": ["--top-module", "tb_" + unit, "-f", tb_f] + build_args,
                "top": "tb_" + unit,
                "args": plusargs,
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
        name, channels, latent = fields[0], fields[1], fields[2]
        build_flags, plusargs = split_build_flags(fields[3:])
        runs.append({
            "name": "top." + name,
            "kind": "top",
            "build_key": "top.%s_%s" % (channels, latent) + "".join("." + f.strip("-+") for f in build_flags),
            "build": ["--top-module", "tb_top", "-GCHANNELS=" + channels, "-GLATENT=" + latent,
                      "-f", "dv/tb/tb.f", "-MAKEFLAGS", "OPT_FAST=-O1"] + build_flags + extra,
            "top": "tb_top",
            "args": plusargs,
        })
        # A run's own +timeout= also sets its time-out in the runner
        for arg in plusargs:
            if arg.startswith("+timeout="):
                runs[-1]["timeout"] = int(arg[len("+timeout="):])
        if name.startswith("upset"):
            upset_build(runs[-1], channels, latent)
    return runs


def upset_build(spec, channels, latent):
    """Upset runs write design state through VPI, on a build whose targets are listed at build time."""
    key = "top.upset_%s_%s" % (channels, latent)
    spec["build_key"] = key
    mdir = os.path.join(BUILD, key)
    spec["build"] += ["--vpi", "dv/upset/upset.vlt", os.path.join(mdir, "upset_datapath.vlt")]
    spec["prepare"] = [sys.executable, "dv/upset/gen_targets.py", channels, latent, mdir]
    spec["args"] = spec["args"] + ["+upset_targets=" + os.path.join(mdir, "upset_targets.txt")]


def compiler_cache():
    """Environment for ccache when it is installed; builds run uncached without it."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        env.setdefault("CCACHE_MAXSIZE", "4G")
        env["CCACHE_BASEDIR"] = ROOT
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env


def call(cmd, log, env=None, pass_fds=(), wall=None):
    """Runs cmd into log and returns its exit code, CPU seconds (with its children) and
    whether the wall-clock limit stopped it."""
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, env=env, pass_fds=pass_fds)
    state = {"reaped": False, "expired": False}
    lock = threading.Lock()

    def expire():
        with lock:
            if not state["reaped"]:
                os.kill(proc.pid, signal.SIGKILL)
                state["expired"] = True
    timer = threading.Timer(wall, expire) if wall else None
    if timer:
        timer.start()

    # os.wait4 instead of Popen.wait, because only it gives the CPU time of this
    # child alone while other threads wait for theirs
    _, status, usage = os.wait4(proc.pid, 0)
    with lock:
        state["reaped"] = True
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, usage.ru_utime + usage.ru_stime, state["expired"]


def longest_coroutine(path):
    """Lines of the longest coroutine that a generated file defines."""
    longest = 0
    start = None
    with open(path, errors="replace") as f:
        for number, line in enumerate(f):
            if start is None:
                if line.startswith("VlCoroutine ") and line.rstrip().endswith("{"):
                    start = number
            elif line.startswith("}"):
                longest = max(longest, number - start)
                start = None
    return longest


def large_sources(mdir, top):
    """Writes a makefile that keeps the files with a long coroutine at -O0, with the plain
    header instead of the precompiled one, which gcc only takes at the level it was built with."""
    rules = []
    for name in sorted(os.listdir(mdir)):
        path = os.path.join(mdir, name)
        if name.endswith(".cpp") and not name.endswith("__Slow.cpp") and longest_coroutine(path) > LARGE_COROUTINE:
            target = name[:-len(".cpp")] + ".o"
            rules.append("%s: override OPT_FAST = -O0\n" % target)
            rules.append("%s: override VK_PCH_I_FAST = -include V%s__pch.h\n" % (target, top))
    with open(os.path.join(mdir, "large_sources.mk"), "w") as f:
        f.write("".join(rules))


def build(mdir, top, args, log, env, pool, prepare=None):
    """Verilates, then compiles with make, whose compile jobs draw cores from the pool."""
    verilate = VERILATOR + ["-Mdir", mdir]
    compile_cmd = ["make", "-C", mdir, "-f", "V%s.mk" % top, "-f", "large_sources.mk"]
    words = iter(args)
    for word in words:
        if word == "-MAKEFLAGS":
            compile_cmd.append(next(words))
        else:
            verilate.append(word)
    verilate_env = {name: value for name, value in env.items() if name not in ("MAKEFLAGS", "MFLAGS")}
    env = dict(env, MAKEFLAGS=pool.makeflags)
    os.makedirs(mdir, exist_ok=True)
    start = time.time()
    cpu = 0.0
    steps = ([(prepare, None)] if prepare else []) + [(verilate, verilate_env), (compile_cmd, env)]
    with open(log, "w") as f:
        for cmd, cmd_env in steps:
            if cmd is compile_cmd:
                large_sources(mdir, top)
            f.write(" ".join(cmd) + "\n")
            f.flush()
            code, seconds, _ = call(cmd, f, cmd_env, (pool.read_fd, pool.write_fd))
            cpu += seconds
            if code != 0:
                return False, time.time() - start, cpu
    return True, time.time() - start, cpu


def run(run_spec, mdir, log, coverage_file):
    cmd = [os.path.join(mdir, "V" + run_spec["top"])] + SEED + run_spec["args"]
    if coverage_file:
        cmd.append("+verilator+coverage+file+" + coverage_file)
    limit = run_spec.get("timeout", TIMEOUT)
    limited = ["sh", "-c", 'ulimit -t %d && exec "$0" "$@"' % limit] + cmd
    start = time.time()
    with open(log, "w") as f:
        f.write(" ".join(cmd) + "\n")
        f.flush()
        code, cpu, expired = call(limited, f, wall=limit * WALL_FACTOR)
    with open(log, errors="replace") as f:
        out = f.read()
    timed_out = expired or code in (-signal.SIGXCPU, -signal.SIGKILL)
    passed = not timed_out and "RESULT: PASS" in out and "RESULT: FAIL" not in out
    return passed, time.time() - start, ("time-out" if timed_out else ""), cpu


class Pool:
    """Cores are tokens in a GNU make jobserver pipe.

    The runner takes one token for every build or run it starts, and the make of
    a running build takes further tokens for its compile jobs, so a core that
    frees up goes to whichever build or run asks first, however late the build
    started. Mutant runs pass one pool to every copy with --jobserver.
    """

    def __init__(self, cores=0, fds=None):
        if fds:
            self.read_fd, self.write_fd = fds
        else:
            self.read_fd, self.write_fd = os.pipe()
            os.write(self.write_fd, b"+" * cores)
        for fd in (self.read_fd, self.write_fd):
            os.set_inheritable(fd, True)
        self.makeflags = "-j --jobserver-auth=%d,%d" % (self.read_fd, self.write_fd)
        self.running = 0
        self.queue = []
        self.count = 0
        self.cond = threading.Condition()

    def submit(self, priority, func):
        with self.cond:
            heapq.heappush(self.queue, (priority, self.count, func))
            self.count += 1
            self.cond.notify_all()

    def _body(self, func):
        try:
            func()
        finally:
            os.write(self.write_fd, b"+")
            with self.cond:
                self.running -= 1
                self.cond.notify_all()

    def _take_token(self):
        # make 4.4 sets the shared read end non-blocking, so we wait in select
        # and read again when another reader has taken the token first
        while True:
            select.select([self.read_fd], [], [])
            try:
                if os.read(self.read_fd, 1):
                    return
            except BlockingIOError:
                pass

    def wait(self):
        while True:
            with self.cond:
                while not self.queue and self.running:
                    self.cond.wait()
                if not self.queue:
                    return

            # Only this loop takes tasks off the queue, so it still holds one
            # when the token arrives
            self._take_token()
            with self.cond:
                _, _, func = heapq.heappop(self.queue)
                self.running += 1
            threading.Thread(target=self._body, args=(func,), daemon=True).start()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--full", action="store_true")
    parser.add_argument("--only", default="", help="run names, or substrings of the names to keep, separated by commas")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and keep one coverage file per run")
    parser.add_argument("--quick", action="store_true",
                        help="build without coverage in build/test-quick, for mutants")
    parser.add_argument("--jobserver", default="",
                        help="R,W descriptors of a shared token pipe, used instead of --jobs")
    opts = parser.parse_args()

    # Coverage builds are the test builds; the others get their own folders
    global BUILD
    if not opts.coverage:
        BUILD = os.path.join(ROOT, "build", "test-quick" if opts.quick else "test-plain")
    logs = os.path.join(BUILD, "logs")
    os.makedirs(logs, exist_ok=True)
    runs = unit_runs() + top_runs(opts.full)
    wanted = opts.only.split(",")
    exact = [r for r in runs if r["name"] in wanted]
    runs = exact or [r for r in runs if any(name in r["name"] for name in wanted)]
    known = {}
    for line in read_lines(os.path.join(ROOT, "dv", "known_issues.txt")):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    if not runs:
        print("no test found")
        print("0 passed, 1 failed")
        return 1

    # Coverage files of an earlier pass would be merged with this one, so they go first
    if opts.coverage:
        if not opts.only:
            shutil.rmtree(COVERAGE_DIR, ignore_errors=True)
        os.makedirs(COVERAGE_DIR, exist_ok=True)

    durations = {}
    durations_file = os.path.join(BUILD, "durations.json")
    if os.path.exists(durations_file):
        with open(durations_file) as f:
            durations = json.load(f)

    builds = {}
    for r in runs:
        builds.setdefault(r["build_key"], r)
    env = compiler_cache()
    if opts.jobserver:
        pool = Pool(fds=[int(fd) for fd in opts.jobserver.split(",")])
    else:
        pool = Pool(max(1, opts.jobs))
    lock = threading.Lock()
    results = {}
    build_times = {}

    def start_runs(key, mdir):
        for r in runs:
            if r["build_key"] != key:
                continue
            coverage_file = os.path.join(COVERAGE_DIR, r["name"] + ".dat") if opts.coverage else ""
            if coverage_file and os.path.exists(coverage_file):
                os.remove(coverage_file)

            def task(r=r, coverage_file=coverage_file):
                result = run(r, mdir, os.path.join(logs, r["name"] + ".log"), coverage_file)
                with lock:
                    results[r["name"]] = result
            # longest runs first, so that they do not end the pass alone
            pool.submit((1, -durations.get(r["name"], 60.0)), task)

    def build_task(key, spec):
        mdir = os.path.join(BUILD, key)
        args = list(spec["build"])
        if opts.coverage:
            args += COVERAGE_FLAGS
        # Unit runs take seconds, so their builds skip optimization
        make_flags = []
        if spec["kind"] == "unit":
            for name in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL"):
                make_flags += ["-MAKEFLAGS", name + "=-O0"]

        def task():
            ok, seconds, cpu = build(mdir, spec["top"], args + make_flags, os.path.join(logs, key + ".build.log"),
                                     env, pool, spec.get("prepare"))
            with lock:
                build_times[key] = (seconds, cpu)
                print("build %-40s %-6s %6.1f s %7.1f s cpu" % (key, "ok" if ok else "FAILED", seconds, cpu),
                      flush=True)
            if ok:
                start_runs(key, mdir)
            else:
                with lock:
                    for r in runs:
                        if r["build_key"] == key:
                            results[r["name"]] = (False, 0.0, "build failed", 0.0)
        return task

    # Work behind each build
    def work(key):
        return durations.get("build." + key, 0.0) + sum(durations.get(r["name"], 0.0)
                                                        for r in runs if r["build_key"] == key)

    # Every build goes ahead of every run, and the build with the most work behind it
    # goes first. Without recorded times the upset build leads, because its runs are
    # the longest of the pass and would otherwise end it alone.
    order = sorted(builds, key=lambda key: (-work(key), "prepare" not in builds[key], builds[key]["kind"] != "top"))
    for rank, key in enumerate(order):
        pool.submit((0, rank), build_task(key, builds[key]))
    pool.wait()

    # Recorded times are CPU seconds, which a loaded machine changes least
    for r in runs:
        if r["name"] in results and results[r["name"]][2] == "":
            durations[r["name"]] = round(results[r["name"]][3], 1)
    for key, (_, cpu) in build_times.items():
        durations["build." + key] = round(cpu, 1)
    with open(durations_file, "w") as f:
        json.dump(durations, f, indent=1, sort_keys=True)

    passed = failed = known_failed = 0
    for r in runs:
        ok, seconds, note, cpu = results.get(r["name"], (False, 0.0, "no result", 0.0))
        if ok:
            passed += 1
            state = "PASS" + (" (listed as a known issue, now passes)" if r["name"] in known else "")
        elif r["name"] in known:
            known_failed += 1
            state = "FAIL (known issue: %s)" % known[r["name"]]
        else:
            failed += 1
            state = "FAIL" + (" (%s)" % note if note else "")
        print("%-44s %-6s %6.1f s %7.1f s cpu" % (r["name"], state, seconds, cpu))
        if not ok:
            print("    log: %s" % os.path.relpath(os.path.join(logs, r["name"] + ".log"), ROOT))

    if opts.coverage and not opts.only:
        with open(os.path.join(COVERAGE_DIR, "runs.txt"), "w") as f:
            f.write("".join(r["name"] + "\n" for r in runs))

    for name in known:
        if not opts.only and name not in results:
            print("known issue %s names no test in this run" % name)
    if known_failed:
        print("%d listed known issues failed as listed" % known_failed)
    total_builds = sum(cpu for _, cpu in build_times.values())
    total_runs = sum(result[3] for result in results.values())
    print("cpu: builds %.0f s, runs %.0f s" % (total_builds, total_runs))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
