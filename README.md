# Sigtuna-AE

Sigtuna-AE is a radiation-tolerant neural trigger block for a calorimeter
front-end ASIC, written in SystemVerilog. Every bunch crossing (ten cycles of a
400 MHz clock) it takes 64 channel energies on eight 16-bit input lanes,
calibrates and quantizes them, runs a 64-32-16 INT8 encoder on a
time-multiplexed 256-MAC array, scores the latent and sends exactly one
CRC-protected frame per crossing, 76 cycles after the crossing's last input
word. Weights sit in two SECDED banks, control state and configuration are
triplicated, and slow control is an ordered-response AXI4-Lite target.

```
 lane_data/valid ──> link_rx ──> calib ──> deskew ──> quant ──> encoder <──> weight_store
                        │                    ▲          │   │      │              ▲
                        │ align              │          │   │   requant ──────────┘
                        ▼                    │          │   │      │
 fc_valid/cmd ──────> timing ── sched ───────┴──────────┼───┼──> trigger
                        │                               │   │      │
                        └──────────────────────> formatter <──── bypass
                                                    │
                                    out_data/valid/sof/eof, trig_valid/bits/bx

 s_axi_* ──> axil_decoder ──> register files of clock_ctrl (global, upsets), timing,
                              link, calib, trigger and weight_store
```

The specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, the review findings are in `doc/design_review.rst`, and
the reference model and testbench are described in `doc/verification.rst`. The
register header for software is `sw/sae_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, with `.f` file lists; `rtl/sae.f` lists the whole design |
| `dv/model/` | C reference model and its DPI layer |
| `dv/tb/` | Top-level testbench and the list of top-level runs (`tests.txt`) |
| `dv/unit/` | Unit testbenches |
| `dv/onnx/` | Network check against onnxruntime |
| `dv/mutants/` | Table of deliberate test bugs (mutants) and the waived survivors |
| `formal/` | SymbiYosys proofs of the slow-control decoder |
| `lint/` | Verilator and slang settings, each waiver with its reason |
| `scripts/` | Thin wrappers that call the tools |
| `sw/` | C register header |
| `syn/` | Synthesis and layout set-up (not yet present, see known issues) |

## Running the checks

The test command is `make ci`, which runs these targets in order. `.ci/run`
installs missing tools and calls it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (`-Wextra -Werror`) on the 64/16, 48/12 and 32/8 builds |
| `make elab` | Yosys (`read_slang`) on the three builds, failing on any latch outside `sae_clock_gate`, a combinational loop, or an undriven or multiply driven net |
| `make test` | Unit testbenches and the top-level runs of `dv/tb/tests.txt`, with assertions on and random initial state on a fixed seed |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` applied to a copy and run against its catching test |

Outside CI: `make test-full` adds the 20,000-crossing bit-exact run, and
`make onnx` installs onnx and onnxruntime with pip and checks the model's
network against a QLinearMatMul graph on 10,000 inputs.

## Features that work

RESULTS_FEATURES

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
