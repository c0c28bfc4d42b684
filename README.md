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

Each item below is exercised by `make test` (unit and top-level testbenches
against the C reference model) unless another target is named.

- Link receiver with word lock per lane, slip and relock, CRC and lost-word
  checks, alignment of the schedule to the latest lane (lanes spread over the
  four-crossing window), per-lane counters, offsets and window results.
- Calibration, deskew buffer (one read per energy register file and crossing)
  and quantization with the shared exponent, in the 64, 48 and 32-channel
  builds.
- The 8 x 32 MAC array with operand gating, both layers with requantization
  (round half to even), in the 16, 12 and 8-value latent builds.
- Weight store with two SECDED banks, corrected reads with write-back, refresh
  crossings, scrubbing in every mode, bank swap at the natural orbit wrap,
  active-bank reads by capture, staged repair of uncorrectable words, ordered
  responses (unit testbench; top-level runs load weights over AXI and swap).
- Trigger with the score, two thresholds, a data-independent prescaler and
  rate counters.
- Zero-suppression and top-12 bypass formats.
- Output frames on two to four lanes with CRC, exactly one per period, at the
  fixed latency L = 76 on every crossing.
- Ordered-response AXI4-Lite decoder with triplicated state, DECERR in queue
  position, and the register files of every unit with triplicated
  configuration and upset counters (`make formal` proves ordering and DECERR
  placement at queue depth 2).
- Triplicated control state with voter refresh, three reset synchronizers,
  and clock gates with three voted enable latches.

## Measured results

| Result | Figure | Target | Measured by |
| --- | --- | --- | --- |
| Bit-exact frames and trigger port, default build | 2,000 crossings, 0 differences | 20,000 | `make test` (`top.bitexact`) |
| Bit-exact frames and trigger port, default build | 20,000 crossings, 0 differences | 20,000 | `make test-full` (`top.full_bitexact`) |
| Latency from the last input word to the last frame word | 76 cycles on every checked crossing | at most 80, constant over 100,000 crossings | `make test`, `make test-full` (20,000 crossings) |
| Other builds bit-exact | 32/8, 48/12, 64/12, 64/8: 1,000 crossings each, 0 differences | every build | `make test` |
| Top-level runs | 22 of 22 pass | all | `make test` |
| Unit testbench runs | 17 of 17 pass (seven testbenches, some in several builds) | all | `make test` |
| Lint | 0 warnings, Verilator `-Wall` and slang, three builds | 0 | `make lint` |
| Elaboration | no latch outside the clock gate, no loop, no undriven or multiply driven net, three builds | clean | `make elab` |
| Decoder proofs | read order, write order, DECERR placement and channel stability proved by k-induction (unbounded); reachability covered to depth 14 | proved | `make formal` |
| Mutants | 28 of 30 caught, 2 waived as equivalent | 30, at most 2 waived | `make mutants` |
| Network check against onnxruntime | 10,000 inputs, 0 differences | 10,000 | `make onnx` |
| Upset tolerance | not measured | no frame differs, one flip per 500 crossings | not built |
| Power at 5% occupancy and in threshold mode | not measured | 45% and 30% | not built |
| Timing at 400 MHz on ASAP7 | not measured | met | not built |

## Known issues

Each line is one issue and its reason.

- The specification does not state at which cycle a lane event shows in its
  counter relative to a read's AR handshake. The model is asked at the first
  RVALID cycle, so a counter read while errored frames keep arriving could
  differ by one. No current run shows such a difference.
- A frame whose CRC word arrives two cycles before a link-reset takes effect
  still commits to the deskew buffer just after the clear. The model discards
  it, and the testbench does not compare frames next to a deskew clear.
- The link unit testbench applies a link-reset at once in its lane model, so
  the boundary fixed in the lane (a CRC word one or two cycles before the
  link-reset) is covered only by `top.link_reset`.
- `make ci` took 22 and 32 minutes in two runs on 8 cores, over the ten-minute aim. Most
  of it is Verilator builds of the testbenches and of the 30 mutants.
- The upset target is not measured. There is no top-level campaign that flips
  weight words, configuration and control state, and no test injects upsets
  into the maintenance pipeline registers, the swap state, the reset
  synchronizers or the clock-gate latches.
- The power target is not measured, and there is no synthesis, timing or
  layout flow yet (`make synth`, `make pnr` and `syn/` are missing). The
  400 MHz timing rests on pipelining by inspection only, and no gate-level
  simulation has been run.
- The coverage target (90% of lines and branches, cover points) is not built.
- The 100,000-crossing latency run is not built. The longest run is 20,000
  crossings.
- A resync that moves the read point earlier skips one crossing, which gets no
  frame (counted in `SKIPS`). The short flagged frames that would keep every
  crossing are not built.
- The model has no scrubber. In `top.weights_scrub_write` it corrects and
  counts the flipped word at the next access instead, which matches the
  design only once the test's write has completed.
- Two mutants (M02, M29) are waived as equivalent by reasoning, without an
  eqy or mcy proof.
- The formatter and bypass units have no upset-injection test. Forcing a copy
  of `sae_tmr_reg` with Verilator gave unreliable results there.
- A failing RTL assertion stops a run without its `RESULT:` line. The runner
  counts such a run as failed.
- The AXI write path accepts one address and data pair every two cycles.
- The bypass unit holds about 8,300 flops, and its datapath is enabled by
  load enables instead of clock gates.
- The top-level test accepts either OKAY or SLVERR for a write that races a
  swap, and the model takes the draining window as 60 cycles.
