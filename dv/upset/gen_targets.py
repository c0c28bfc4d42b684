#!/usr/bin/env python3
"""Lists the upset targets of one sae_top build from Verilator's elaborated hierarchy."""
import argparse
import json
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Instance names of sae_tmr_reg that hold a register of the register map. Every other
# triplicated register is control state.
CONFIG_NAMES = {
    "u_mode", "u_out_lanes", "u_lane_en", "u_clk_en", "u_scratch", "u_ped", "u_gain",
    "u_q_offset", "u_lock_good", "u_lock_bad", "u_thr_hi", "u_thr_lo", "u_prescale",
    "u_zs_thr", "u_scrub",
}

# Units whose own flops form the untriplicated datapath
DATAPATH_UNITS = {
    "u_deskew": "deskew",
    "u_quant": "quantization",
    "u_encoder": "array",
    "u_requant": "requantization",
    "u_trigger": "trigger",
    "u_bypass": "bypass",
    "u_formatter": "formatter",
}

# Common cells whose state is reached through their own classes
CELLS = {"sae_tmr_reg", "sae_reset_sync", "sae_clock_gate", "sae_regfile"}

# Slow-control helpers inside the datapath units hold no crossing data
NOT_DATAPATH = {"sae_csr_slave", "sae_control_counter"}

# Untriplicated flops outside the datapath units, by the module that holds them
UNPROTECTED = {
    "sae_calib": "calib",
    "sae_link_lane": "link",
    "sae_weight_port_slice": "port",
    "sae_weight_maintenance": "maint",
    "sae_csr_slave": "hold",
    "sae_weight_csr": "hold",
    "sae_unit_gate": "gate",
}

# Modules that hold slow-control responses while they wait. Their flops and register
# copies are listed once more as class response, so that triplicated copies added there
# are flipped with the response waiting as well.
RESPONSE_MODULES = {"sae_csr_slave", "sae_weight_csr", "sae_axil_queue"}


def elaborate(channels, latent, work):
    # SYNTHESIS leaves out the flops that only feed assertions
    cmd = ["verilator", "--json-only", "-Wno-fatal", "-DSYNTHESIS", "lint/verilator.vlt", "-f", "rtl/sae.f",
           "--top-module", "sae_top", "-GCHANNELS=" + channels, "-GLATENT=" + latent,
           "-Mdir", work]
    subprocess.run(cmd, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    with open(os.path.join(work, "Vsae_top.tree.json")) as f:
        return json.load(f)


def index_nodes(tree):
    nodes = {}
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict):
            if "addr" in node:
                nodes[node["addr"]] = node
            for value in node.values():
                if isinstance(value, list):
                    stack.extend(value)
    return nodes


def unpacked_range(var, nodes):
    """Element indices of a one-dimensional unpacked array, [] for a packed variable,
    None for deeper arrays."""
    dtype = nodes.get(var.get("dtypep"))
    for _ in range(8):
        if dtype is None:
            return []
        if dtype["type"] == "UNPACKARRAYDTYPE":
            inner = nodes.get(dtype.get("refDTypep"))
            if inner is not None and inner["type"] == "UNPACKARRAYDTYPE":
                return None
            left, right = (int(dtype["rangep"][0][side][0]["name"].split("h")[-1], 16)
                           for side in ("leftp", "rightp"))
            return list(range(min(left, right), max(left, right) + 1))
        following = dtype.get("refDTypep") or dtype.get("dtypep")
        if following == dtype.get("addr"):
            return []
        dtype = nodes.get(following)
    return []


def flops(module, nodes):
    """(scope, name) of variables assigned with <= in an always block, generate scopes included."""
    found = []

    def assigned(node, names):
        if isinstance(node, dict):
            if node.get("type") == "ASSIGNDLY":
                stack = list(node.get("lhsp", []))
                while stack:
                    part = stack.pop()
                    if part.get("type") == "VARREF":
                        names.add(part["name"])
                        break
                    stack.extend(part.get("fromp", []))
            for value in node.values():
                if isinstance(value, list):
                    for child in value:
                        assigned(child, names)

    def scan(block, scope, outer):
        stmts = block.get("stmtsp", []) + block.get("itemsp", [])
        local = dict(outer)
        local.update({s["name"]: (scope, s) for s in stmts if s["type"] == "VAR"})
        names = set()
        for stmt in stmts:
            if stmt["type"] == "ALWAYS":
                assigned(stmt, names)
            elif stmt["type"] == "GENBLOCK":
                scan(stmt, scope + "." + stmt["name"] if stmt.get("name") else scope, local)
        for name in sorted(names):
            if name in local and not name.startswith("_V"):
                found.append(local[name])

    scan(module, "", {})
    return found


def walk(tree):
    nodes = index_nodes(tree)
    top = next(m for m in tree["modulesp"] if m["origName"] == "sae_top")
    instances = []

    def visit(node, path):
        for stmt in node.get("stmtsp", []) + node.get("itemsp", []):
            if stmt["type"] == "CELL":
                module = nodes[stmt["modp"]]
                child = path + "." + stmt["name"]
                instances.append((child, module))
                visit(module, child)
            elif stmt["type"] in ("GENBLOCK", "BEGIN"):
                visit(stmt, path + "." + stmt["name"] if stmt.get("name") else path)

    visit(top, "u_dut")
    return nodes, instances


def latch_modules(tree):
    """Names of the modules that contain an always_latch block."""
    found = set()
    for module in tree["modulesp"]:
        stack = [module]
        while stack:
            node = stack.pop()
            if isinstance(node, dict):
                if node.get("type") == "ALWAYS" and node.get("keyword") == "always_latch":
                    found.add(module["origName"])
                    break
                for value in node.values():
                    if isinstance(value, list):
                        stack.extend(value)
    return found


def enclosing(path, kinds):
    """Module of the nearest instance above path, generate scopes skipped."""
    parts = path.split(".")
    for end in range(len(parts) - 1, 0, -1):
        scope = ".".join(parts[:end])
        if scope in kinds:
            return kinds[scope]
    return "sae_top"


def unprotected_class(kind, scope):
    if kind != "sae_weight_port_slice":
        return UNPROTECTED[kind]
    return "writeback" if scope.startswith(".u_code") else "port"


def owner(path, module, kinds):
    """Module whose state a flop is, and the flop's scope inside that module. A
    sae_gated_reg only wraps a register, and the hold flop of a sae_unit_gate only
    keeps its gate open one more cycle. Both count as state of the module around them."""
    if module["origName"] not in ("sae_gated_reg", "sae_unit_gate"):
        return module["origName"], ""
    parts = path.split(".")
    for end in range(len(parts) - 1, 0, -1):
        if ".".join(parts[:end]) in kinds:
            return kinds[".".join(parts[:end])], "." + ".".join(parts[end:])
    return "sae_top", "." + ".".join(parts[1:])


def inside(path, kinds, modules):
    parts = path.split(".")
    return any(kinds.get(".".join(parts[:end])) in modules for end in range(2, len(parts)))


def write_if_changed(path, text):
    # keeps the timestamp of an unchanged file, so that make has nothing to redo
    if os.path.exists(path):
        with open(path) as f:
            if f.read() == text:
                return
    with open(path, "w") as f:
        f.write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("channels")
    parser.add_argument("latent")
    parser.add_argument("out_dir")
    opts = parser.parse_args()
    os.makedirs(opts.out_dir, exist_ok=True)
    tree = elaborate(opts.channels, opts.latent, os.path.join(opts.out_dir, "hierarchy"))
    nodes, instances = walk(tree)

    # A latch outside the clock gate would be state that no class covers
    stray = sorted(latch_modules(tree) - {"sae_clock_gate"})
    if stray:
        print("latches outside sae_clock_gate, no upset class for them: " + ", ".join(stray))
        return 1
    kinds = {path: module["origName"] for path, module in instances}
    gate_parents = {}

    lines = []
    public = {}
    skipped = []
    unclassed = []
    for path, module in instances:
        kind = module["origName"]
        leaf = path.rsplit(".", 1)[1]
        unit = path.split(".")[1]
        if kind == "sae_tmr_reg":
            group = "config" if leaf in CONFIG_NAMES else "control"
            lines += ["%s %s.copy%d" % (group, path, c) for c in range(3)]
        elif kind == "sae_reset_sync":
            lines += ["reset %s.stage%d" % (path, s) for s in (1, 2)]
        elif kind == "sae_clock_gate":
            lines += ["gate %s.en_latch%d" % (path, c) for c in range(3)]
            parent = enclosing(path, kinds)
            gate_parents[parent] = gate_parents.get(parent, 0) + 1
        elif kind == "sae_regfile":
            words = [s["name"] for s in module["stmtsp"] if s["type"] == "GENBLOCK"]
            words = [w for w in words if "[" in w] or words
            group = "weight" if unit == "u_weight_store" else "datapath"
            for word in words:
                lines.append("%s %s.%s.word_q" % (group, path, word))
        elif kind not in CELLS:
            state, inner = owner(path, module, kinds)
            for scope, var in flops(module, nodes):
                target = "%s%s.%s" % (path, scope, var["name"])
                if state in UNPROTECTED:
                    group = unprotected_class(state, inner + scope)
                elif unit in DATAPATH_UNITS and state not in NOT_DATAPATH:
                    group = "datapath"
                elif kind in UNPROTECTED:
                    # a unit gate's hold flop in a unit without a class of its own
                    group = UNPROTECTED[kind]
                else:
                    unclassed.append(target)
                    continue
                elements = unpacked_range(var, nodes)
                if elements is None:
                    skipped.append(target)
                    continue
                if elements:
                    lines += ["%s %s[%d]" % (group, target, i) for i in elements]
                else:
                    lines.append("%s %s" % (group, target))
                public.setdefault(kind, set()).add(var["name"])

    # Untriplicated state that no class covers would never be flipped
    if unclassed:
        print("flops outside every upset class: " + ", ".join(unclassed))
        return 1

    lines = list(dict.fromkeys(lines))
    lines += ["response " + line.split()[1] for line in lines
              if line.split()[0] in ("hold", "control") and inside(line.split()[1], kinds, RESPONSE_MODULES)]
    text = "# Generated by dv/upset/gen_targets.py from the elaborated sae_top\n"
    text += "".join("# multi-dimensional, not injected: %s\n" % path for path in skipped)
    write_if_changed(os.path.join(opts.out_dir, "upset_targets.txt"), text + "\n".join(lines) + "\n")
    text = "`verilator_config\n// Generated by dv/upset/gen_targets.py\n"
    for module in sorted(public):
        for name in sorted(public[module]):
            text += 'public_flat_rw -module "%s" -var "%s"\n' % (module, name)
    write_if_changed(os.path.join(opts.out_dir, "upset_datapath.vlt"), text)

    counts = {}
    for line in lines:
        counts[line.split()[0]] = counts.get(line.split()[0], 0) + 1
    print("upset targets: " + ", ".join("%s %d" % item for item in sorted(counts.items())) +
          ", multi-dimensional datapath arrays left out %d" % len(skipped))
    print("clock gates by enclosing module: " +
          ", ".join("%s %d" % item for item in sorted(gate_parents.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
