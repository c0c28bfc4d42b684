#!/usr/bin/env python3
"""Work counts, clock gate openings and flop toggles of the three power windows on the RTL."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import time
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "activity")
BINARY = os.path.join(BUILD, "obj", "Vtb_top")

# The windows of make power, in its order, on the same seed
WINDOWS = [
    ("full", "encoder_full", ["+power_mode=0", "+occupancy=100"]),
    ("5%", "encoder_5pct", ["+power_mode=0", "+occupancy=5"]),
    ("zs", "threshold_full", ["+power_mode=1", "+occupancy=100"]),
]
RUN_ARGS = ["+verilator+seed+1", "+verilator+rand+reset+2", "+test=power", "+pattern=exact"]

WORK_ROWS = [
    ("crossings", "crossings (full periods)"),
    ("encoder_crossings", "encoder crossings"),
    ("encoder_enable_cycles", "encoder clock enable cycles"),
    ("layer1_issues", "layer-one issue cycles"),
    ("layer1_nonzero_operands", "layer-one nonzero operands"),
    ("layer2_issues", "layer-two issue cycles"),
    ("layer2_nonzero_half_rows", "layer-two nonzero half-rows"),
    ("weight_words_requested", "weight words requested"),
    ("weight_words_read", "weight words read"),
    ("bias_words_requested", "bias words requested"),
    ("bias_words_read", "bias words read"),
    ("maintenance_reads", "maintenance bank reads"),
    ("bank_write_cycles", "bank write cycles"),
    ("acc_beats", "acc beats"),
    ("requant_beats", "requantized beats"),
]


def fail(message):
    print(f"activity: {message}")
    print("RESULT: FAIL")
    sys.exit(1)


def source_key(command):
    files = ["rtl/sae.f", "dv/tb/tb.f", "dv/tb/c_files.txt", "lint/verilator.vlt"]
    files += read_list("dv/tb/c_files.txt")
    for folder in ["rtl", "dv/tb", "dv/activity"]:
        files += sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, folder, "**", "*"),
                                                                    recursive=True) if os.path.isfile(p))
    digest = hashlib.sha1(" ".join(command).encode())
    for name in files:
        with open(os.path.join(ROOT, name), "rb") as handle:
            digest.update(name.encode() + handle.read())
    return digest.hexdigest()


def read_list(path):
    with open(os.path.join(ROOT, path)) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


def build(jobs):
    config = toggle_config(flop_names()[1])
    # -O0 as in scripts/gate.sh, because gcc takes far longer on the largest generated file at -O2
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
               "--x-initial", "unique", "--coverage-toggle", "--coverage-per-instance",
               "--coverage-max-width", "65536", "-j", str(jobs), "lint/verilator.vlt", config,
               "-f", "rtl/sae.f", "--top-module", "tb_top", "-GCHANNELS=64", "-GLATENT=16", "-Idv/tb",
               "-f", "dv/tb/tb.f", "-f", "dv/activity/activity.f", "-MAKEFLAGS", "OPT_FAST=-O0",
               "-MAKEFLAGS", "OPT_SLOW=-O0", *read_list("dv/tb/c_files.txt"),
               "-Mdir", os.path.join(BUILD, "obj")]
    key = source_key(command + [open(config).read()])
    key_file = os.path.join(BUILD, "build.key")
    if os.path.exists(BINARY) and os.path.exists(key_file) and open(key_file).read() == key:
        print("activity: reusing the build")
        return
    if os.path.exists(key_file):
        os.remove(key_file)
    print("activity: building tb_top (64 channels, latent 16) with toggle coverage")
    with open(os.path.join(BUILD, "build.log"), "w") as log:
        if subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            fail("build failed, see build/activity/build.log")
    with open(key_file, "w") as handle:
        handle.write(key)


def run_windows(window_length, seed):
    runs = []
    for _, name, args in WINDOWS:
        toggles = os.path.join(BUILD, name + ".toggles.dat")
        if os.path.exists(toggles):
            os.remove(toggles)
        log = open(os.path.join(BUILD, name + ".log"), "w")
        # The end-of-run coverage file holds the whole run, so it is dropped
        command = [BINARY, *RUN_ARGS, *args, f"+seed={seed}", f"+window={window_length}",
                   f"+activity_toggles={toggles}",
                   "+verilator+coverage+file+" + os.path.join(BUILD, name + ".end.dat")]
        runs.append((name, log, subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)))
    for name, log, process in runs:
        process.wait()
        log.close()
        end = os.path.join(BUILD, name + ".end.dat")
        if os.path.exists(end):
            os.remove(end)


# Counter lines of one run

def read_counts(name):
    path = os.path.join(BUILD, name + ".log")
    text = open(path).read()
    if "RESULT: PASS" not in text:
        fail(f"{name}: the power scenario failed, see build/activity/{name}.log")
    window = None
    work = {}
    gates = {}
    for line in text.splitlines():
        if not line.startswith("activity: "):
            continue
        words = line.split()
        if words[1] == "window" and len(words) == 4:
            window = (int(words[2]), int(words[3]))
        elif words[1] == "work" and len(words) == 4:
            work[words[2]] = int(words[3])
        elif words[1] == "gate" and len(words) == 4:
            gates[instance_path(words[2], ".u_activity")] = int(words[3])
        else:
            fail(f"{name}: unparsed counter line '{line}'")
    if window is None:
        fail(f"{name}: no window line in build/activity/{name}.log")
    if window[0] != 1 or window[1] == 0:
        fail(f"{name}: expected one measured window, found {window[0]} of {window[1]} cycles in total")
    missing = [key for key, _ in WORK_ROWS if key not in work]
    if missing:
        fail(f"{name}: no work count for {', '.join(missing)}")
    if not gates:
        fail(f"{name}: no clock gate counters")
    return window[1], work, gates


def instance_path(path, suffix=""):
    prefix = "tb_top.u_dut."
    if not path.startswith(prefix) or not path.endswith(suffix):
        fail(f"counter outside the design: {path}")
    return path[len(prefix):len(path) - len(suffix)]


# Flop toggles from the toggle coverage of the window

def flop_names():
    """Names given a nonblocking assignment per module, which the RTL does in always_ff only, and the
    lines of their declarations per file."""
    names = defaultdict(set)
    lines = defaultdict(set)
    assignment = re.compile(r"(?:^|[;):]|\belse\b|\bbegin\b)\s*([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)*"
                            r"(?:\.\w+\s*)*<=", re.M)

    def blank(match):
        return "\n" * match.group(0).count("\n")

    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        name = os.path.relpath(path, ROOT)
        text = re.sub(r"//.*", "", open(path).read())
        text = re.sub(r"/\*.*?\*/", blank, text, flags=re.S)
        text = re.sub(r"\bfor\s*\([^;]*;[^;]*;", blank, text)
        text = re.sub(r"`ifndef SYNTHESIS.*?`endif", blank, text, flags=re.S)
        lines[name] = set()
        starts = [(m.start(), m.group(1)) for m in re.finditer(r"\bmodule\s+(\w+)", text)]
        for index, (start, module) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            part = text[start:end]
            names[module] |= set(assignment.findall(part))
            # SystemVerilog declares before use, so the first mention is the declaration
            for flop in names[module]:
                first = re.search(rf"\b{flop}\b", part)
                lines[name].add(text.count("\n", 0, start + first.start()) + 1)
    return names, lines


def toggle_config(lines):
    """Verilator configuration that leaves toggle coverage on the flop declarations only, because
    coverage of every net doubles the generated code."""
    config = ["`verilator_config"]
    for name, kept in sorted(lines.items()):
        total = open(os.path.join(ROOT, name)).read().count("\n") + 1
        first = 1
        for line in sorted(kept) + [total + 1]:
            if line > first:
                config.append(f'coverage_off -file "*{name}" -lines {first}-{line - 1}')
            first = line + 1
    path = os.path.join(BUILD, "toggles.vlt")
    with open(path, "w") as handle:
        handle.write("\n".join(config) + "\n")
    return path


POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_toggles(path, flops):
    """Flop bit toggles per instance, and the flop bits per instance."""
    if not os.path.exists(path):
        fail(f"no toggle counts in {os.path.relpath(path, ROOT)}")
    toggles = defaultdict(int)
    bits = defaultdict(int)
    seen = defaultdict(set)
    for line in open(path, errors="replace"):
        match = POINT.match(line.rstrip("\n"))
        if not match:
            if line.startswith("#"):
                continue
            fail(f"unparsed toggle line in {os.path.relpath(path, ROOT)}: {line.strip()[:80]}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") != "toggle":
            continue
        module = fields["page"].split("/", 1)[1].split("__")[0]
        signal, direction = fields["o"].rsplit(":", 1)
        parts = [re.sub(r"(\[[^\]]*\])+$", "", part) for part in signal.split(".")]
        names = flops.get(module, set())
        hit = next((i for i, part in enumerate(parts) if part in names), None)
        if hit is None:
            continue
        scope = fields["h"] + "".join("." + part for part in signal.split(".")[:hit])
        instance = "" if scope == "tb_top.u_dut" else instance_path(scope)
        toggles[instance] += int(match.group(2))
        if direction == "0->1":
            bits[instance] += 1
        seen[module].add(parts[hit])
    if not toggles:
        fail(f"no flop toggle points in {os.path.relpath(path, ROOT)}")
    return toggles, bits, seen


# Grouping

def collapse(path):
    """Generate indices fold into [*], except the bank index, since the banks have different roles."""
    return re.sub(r"(?<!g_bank)\[\d+\]", "[*]", path)


def level(path, depth):
    """Instance path down to its depth-th instance, with generate blocks between."""
    parts = path.split(".") if path else []
    kept = []
    instances = 0
    for part in parts:
        if instances == depth:
            break
        kept.append(part)
        if part.startswith("u_"):
            instances += 1
    if instances < depth and len(kept) == len(parts):
        return ".".join(kept) + (" (own)" if kept else "sae_top (own)")
    return ".".join(kept)


def ratio(part, whole):
    return f"{part / whole:8.3f}" if whole else "       -"


def table(title, header, rows):
    width = max([len(header[0])] + [len(row[0]) for row in rows])
    print()
    print(title)
    print(f"  {header[0]:<{width}} " + " ".join(f"{h:>10}" for h in header[1:]))
    for row in rows:
        print(f"  {row[0]:<{width}} " + " ".join(f"{str(v):>10}" for v in row[1:]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--window", type=int, default=int(os.environ.get("POWER_WINDOW", 200)))
    parser.add_argument("--seed", type=int, default=int(os.environ.get("GATE_SEED", 1)))
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs of the build")
    parser.add_argument("--depth", type=int, default=2, help="instance depth of the toggle table")
    parser.add_argument("--all", action="store_true", help="one row per clock gate, without folding")
    parser.add_argument("--report-only", action="store_true", help="read the logs of the last run")
    args = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    os.makedirs(BUILD, exist_ok=True)
    start = time.time()

    if not args.report_only:
        build(args.jobs)
        built = time.time()
        run_windows(args.window, args.seed)
        print(f"activity: build {built - start:.0f} s, three windows {time.time() - built:.0f} s")

    labels = [label for label, _, _ in WINDOWS]
    flops = flop_names()[0]
    counts = []
    for _, name, _ in WINDOWS:
        cycles, work, gates = read_counts(name)
        toggles, bits, seen = read_toggles(os.path.join(BUILD, name + ".toggles.dat"), flops)
        counts.append({"cycles": cycles, "work": work, "gates": gates, "toggles": toggles, "bits": bits})

    # Every flop name of an instantiated module must have toggle points
    pages = set(seen)
    unmeasured = sorted(f"{module}.{signal}" for module in pages for signal in flops[module] - seen[module])
    if unmeasured:
        fail("flops without toggle points: " + ", ".join(unmeasured))

    if set(counts[0]["gates"]) != set(counts[1]["gates"]) or set(counts[0]["gates"]) != set(counts[2]["gates"]):
        fail("the windows do not report the same clock gates")

    full, low, zs = counts
    cycles = ", ".join(f"{label} {c['cycles']}" for label, c in zip(labels, counts))
    print(f"\nwindow cycles: {cycles}")

    rows = []
    for key, text in WORK_ROWS:
        values = [c["work"][key] for c in counts]
        rows.append((text, *values, ratio(values[1], values[0])))
    table("Work in the window", ["count", *labels, "5%/full"], rows)

    # Clock gates: open cycles over window cycles
    groups = defaultdict(list)
    for path in full["gates"]:
        groups[path if args.all else collapse(path)].append(path)
    by_unit = defaultdict(list)
    for key, paths in groups.items():
        fractions = [sum(c["gates"][p] for p in paths) / (c["cycles"] * len(paths)) for c in counts]
        by_unit[key.split(".")[0]].append((key, len(paths), fractions))
    print("\nClock gates: fraction of window cycles open (mean over the folded instances)")
    for unit in sorted(by_unit):
        rows = [(key, n, *(f"{f:.3f}" for f in fractions), ratio(fractions[1], fractions[0]))
                for key, n, fractions in sorted(by_unit[unit])]
        table(unit, ["gate", "count", *labels, "5%/full"], rows)

    # Flop toggles per unit and per instance below it
    totals = [defaultdict(int) for _ in counts]
    bit_totals = defaultdict(int)
    for depth in range(1, args.depth + 1):
        for index, c in enumerate(counts):
            for path, value in c["toggles"].items():
                totals[index][(depth, collapse(level(path, depth)))] += value
        for path, value in full["bits"].items():
            bit_totals[(depth, collapse(level(path, depth)))] += value
    keys = sorted(set(totals[0]) | set(totals[1]) | set(totals[2]), key=lambda k: (k[1].split(".")[0], k[0], k[1]))
    rows = []
    for key in keys:
        values = [t[key] for t in totals]
        rows.append(("  " * (key[0] - 1) + key[1], bit_totals[key], *values, ratio(values[1], values[0])))
    grand = [sum(c["toggles"].values()) for c in counts]
    rows.append(("all flops", sum(full["bits"].values()), *grand, ratio(grand[1], grand[0])))
    table("Flop bit toggles in the window", ["instance", "bits", *labels, "5%/full"], rows)

    print(f"\nactivity: done in {time.time() - start:.0f} s")
    print("RESULT: PASS")


if __name__ == "__main__":
    main()
