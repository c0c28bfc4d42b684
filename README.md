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
the reference model and testbench are described in `doc/verification.rst`.
Synthesis and timing are described in `doc/implementation.rst`, the unit
layouts in `doc/layout.rst`. The register header for software is
`sw/sae_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, with `.f` file lists; `rtl/sae.f` lists the whole design |
| `dv/model/` | C reference model and its DPI layer |
| `dv/tb/` | Top-level testbench and the list of top-level runs (`tests.txt`) |
| `dv/unit/` | Unit testbenches |
| `dv/axil/` | Concurrent SVA checker of the slow-control decoder, bound in simulation |
| `dv/upset/` | Upset-injection target list generator and VPI injector |
| `dv/coverage/` | Cover points, coverage settings and the list of exclusions |
| `dv/gate/` | Gate-level replay testbench and power script for the netlist |
| `dv/onnx/` | Network check against onnxruntime |
| `dv/mutants/` | Table of deliberate test bugs (mutants) and the waived survivors |
| `formal/` | SymbiYosys proofs of the slow-control decoder |
| `lint/` | Verilator and slang settings, each waiver with its reason |
| `syn/` | Synthesis configuration, the one SDC, STA script and per-unit layout settings |
| `scripts/` | Thin wrappers that call the tools |
| `sw/` | C register header |

## Running the checks

The test command is `make ci`, which runs these targets in order. `.ci/run`
installs missing tools and calls it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (`-Wextra -Werror`) on the 64/16, 48/12 and 32/8 builds |
| `make elab` | Yosys (`read_slang`) on the three builds, failing on any latch outside `sae_clock_gate`, a combinational loop, or an undriven or multiply driven net |
| `make test` | Unit testbenches and the top-level runs of `dv/tb/tests.txt`, with assertions on, random initial state on a fixed seed and coverage collection; each testbench is built once per configuration |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` applied to a copy and run against its catching test |
| `make coverage` | Merges the coverage of `make test` and checks lines, branches and cover points |

Outside CI:

| Target | What it runs |
| --- | --- |
| `make test-full` | `make test` plus the 20,000-crossing bit-exact run and the 100,000-crossing upset and latency run |
| `make onnx` | Installs onnx and onnxruntime with pip and checks the model's network against a QLinearMatMul graph on 10,000 inputs |
| `make synth` | ASAP7 synthesis of the default build with the OpenROAD flow scripts, OpenSTA at the slow and fast corners, and the netlist checks of the redundant copies (`FLOW_HOME` must be set) |
| `make gate` | The synthesized netlist in Icarus Verilog, from X, replaying a recorded top-level run with the model's expected outputs |
| `make power` | Three power windows on the netlist in Icarus and OpenSTA `report_power` |
| `make pnr` | Unit-by-unit layout with the OpenROAD flow on ASAP7 (`PNR_UNITS` picks units) |

## Features that work

Each item below is exercised by `make test` (unit and top-level testbenches
against the C reference model) unless another target is named.

- Link receiver with word lock per lane, slip and relock, CRC and lost-word
  checks, alignment of the schedule to the latest lane (lanes spread over the
  four-crossing window), per-lane counters, offsets and window results.
- Schedule moves in both directions with one frame per crossing: a later
  schedule stretches the gap between periods, an earlier one gives the
  crossings that no longer fit two-cycle short periods with short flagged
  frames, and full frames keep the exact latency. The output around a deskew
  clear (resync or link-reset) is defined to the cycle, and every frame and
  trigger-port word is compared with the model in every run.
- Calibration, deskew buffer (one read per energy register file and crossing)
  and quantization with the shared exponent, in the 64, 48 and 32-channel
  builds.
- The 8 x 32 MAC array with operand gating, both layers with requantization
  (round half to even), in the 16, 12 and 8-value latent builds.
- Weight store with two SECDED banks, corrected reads with write-back, refresh
  crossings, scrubbing in every mode, bank swap at the natural orbit wrap,
  active-bank reads by capture, staged repair of uncorrectable words, ordered
  responses. Top-level runs cover active-bank reads just before a swap and
  before a change to bypass, a scrub correction meeting a write on one word,
  and exactly one zero half-row in layer two.
- Trigger with the score, two thresholds, a data-independent prescaler and
  rate counters.
- Zero-suppression and top-12 bypass formats.
- Output frames on two to four lanes with CRC, exactly one per period, at the
  fixed latency L = 76 on every full crossing.
- Ordered-response AXI4-Lite decoder with triplicated state, DECERR in queue
  position, and the register files of every unit with triplicated
  configuration and upset counters. `make formal` proves ordering and DECERR
  placement at queue depth 2, and the same properties run as concurrent SVA
  in every simulation that contains the decoder.
- Triplicated control state with voter refresh, three reset synchronizers,
  and clock gates with three voted enable latches, with single-bit upsets
  injected into every class of protected state at the top level.

## Measured results

| Result | Figure | Target | Measured by |
| --- | --- | --- | --- |
| Bit-exact frames and trigger port, default build | 2,000 crossings, 0 differences | 20,000 | `make test` (`top.bitexact`) |
| Bit-exact frames and trigger port, default build | 20,380 frames, 0 differences | 20,000 | `make test-full` (`top.full_bitexact`) |
| Latency from the last input word to the last frame word | 76 cycles on every full frame: 20,102 crossings in `top.full_bitexact`, and 100,519 crossings in `top.upset_full` on the RTL before the schedule-move changes | at most 80, constant over 100,000 crossings | `make test-full` (`top.upset_full`) |
| Other builds bit-exact | 32/8, 48/12, 64/12, 64/8: 1,000 crossings each, 0 differences | every build | `make test` |
| Schedule moves | earlier by 1, 9, 10, 25 and 39 cycles and later by the same, in every mode and at two to four output lanes, 64/16, 48/12 and 32/8, one frame per crossing | one frame per crossing | `make test` (`top.moves_*`, `top.clears*`) |
| Top-level runs | 55 of 55 pass | all | `make test` |
| Unit testbench runs | 18 of 18 pass (seven testbenches, some in several builds) | all | `make test` |
| Upset campaign, short | 4,525 crossings, 20 flips (weight 3, configuration 5, control 5, reset synchronizer 2, gate latch 5), 4,865 frames, 0 differing output cycles, correction counters reconciled at 22 checkpoints | no frame differs, every weight flip counted | `make test` (`top.upset`) |
| Upset campaign, long | 100,519 crossings, 200 flips (weight 52, configuration 34, control 47, reset synchronizer 27, gate latch 40), 100,859 frames, 0 differing output cycles, counters reconciled at 202 checkpoints (one run, on the RTL before the schedule-move changes) | no frame differs, one flip per 500 crossings, every weight flip counted | `make test-full` (`top.upset_full`) |
| Datapath upsets | 140 flips, 20 per unit, 15 frames excused within 150 cycles of their flip, no other difference (one run on the pre-merge branch) | only the crossing in flight may differ | `make test` (`top.upset_datapath`) |
| Coverage of `rtl/` | 99.6% of lines (819/822) and 98.7% of branches (816/827), 2 exclusions; `sae_encoder_out.sv` (87.5%) and `sae_weight_counters.sv` (83.3%) are below 90% of branches on their own | 90% of lines and of branches | `make coverage` |
| Cover points | 39 of 39 hit | every point | `make coverage` |
| Lint | 0 warnings, Verilator `-Wall` and slang, three builds | 0 | `make lint` |
| Elaboration | no latch outside the clock gate, no loop, no undriven or multiply driven net, three builds | clean | `make elab` |
| Decoder proofs | read order, write order, DECERR placement and channel stability proved by k-induction (unbounded); reachability covered to depth 14 | proved | `make formal` |
| Mutants | 28 of 30 caught, 2 waived as equivalent (M13 and M25 left the table when their lines were rewritten, M31 and M32 were drawn in their place) | 30, at most 2 waived | `make mutants` |
| Network check against onnxruntime | 10,000 inputs, 0 differences (last run before this release's changes, which do not touch the model's network) | 10,000 | `make onnx` |
| Synthesis, default build | 709,043 cells, 105,062 um2, 123,040 flops, 4,290 latches; 58 minutes on a loaded machine | none | `make synth` |
| Worst setup slack at WC (SS), ideal clock, no wires | +129.6 ps to flops, 0 ps to latches (met by borrowing), +923.9 ps at the clock-gating checks | no negative slack | `make synth` |
| Worst hold slack at BC (FF), before hold repair | +32 ps | no negative slack after layout | `make synth` |
| Redundant copies kept by synthesis | 20,709 register copies (6,903 bits x 3), 3 x 2 synchronizer flops, 1,430 x 3 gate latches, 52,992 weight flops (2 x 368 x 72) | every copy | `make synth` |
| Layout at 400 MHz, WC and BC | `link_lane` (1,919 cells, setup +1169.6 ps, hold +3.9 ps), `encoder_column` (5,620 cells, +496.5 ps, +0.2 ps) and `axil_decoder` (6,325 cells, +1062.3 ps, +16.7 ps) pass with every net routed and 0 DRC; `quant` fails hold, `trigger` was stopped; the other units are not laid out | every unit routed, 0 DRC, no negative slack | `make pnr` |
| Gate-level run of the netlist | not complete: two replays on an earlier netlist matched the model over about 2,600 cycles each from X | bit-exact, every control output known after reset | `make gate` |
| Power at 5% occupancy, encoder mode | 75.7% of full occupancy in a partial 144-cycle window (49.85 mW against 65.82 mW, TT corner, ideal clock) on an earlier netlist | at most 45% | `make power` (run by hand on a cut window) |
| Power in threshold mode against encoder mode | not measured | at most 30% | `make power` |
| `make ci` duration | about 24 minutes on 8 cores with the earlier runner. On 2 cores of a loaded machine, 107 minutes summed over the stages (lint 41 s, elab 88 s, test 89 min, formal 79 s, mutants 13.7 min, coverage 3 s) with two upset runs stopped at their time-out | 30 min on 8 cores, within 120 min on 2 | `make ci` (`JOBS=2`) |

## Known issues

Each line is one issue and its reason.

- The power target is missed in the first, partial measurement: at 5%
  occupancy the block draws 75.7% of its full-occupancy power, against 45%.
  About 36% of the flops are clocked every cycle whatever the occupancy: every
  `sae_tmr_reg` copy loads through an enable mux instead of a clock gate, the
  register-file read registers, the weight store's array port and the whole
  bypass unit have no clock gate, and the upset counters of the clock
  controller count on an ungated clock. The threshold-mode ratio is not
  measured. `make power` has not run end to end, because the Icarus replay of
  the netlist of about 750,000 cells runs at about one cycle per second, so three
  windows take more than two hours, and its compile needs 5 to 8 GB.
- `make gate` has not run end to end (about 75 minutes of replay), so the
  netlist's bit-exact run and its known control outputs after reset are shown
  only over the first 2,600 cycles of two replays on an earlier netlist.
- The worst setup path of `make synth` has only +129.6 ps of slack with an
  ideal clock and no wires. It runs 48 cells deep across four units, from the
  encoder's layer-two serializer through the requantization bias read and the
  weight store's capture logic into the register-file read registers, so it
  is likely to fail once wires and the clock tree are added. The synthesis
  figures were taken on this release's RTL before the one-gate change of the
  weight store's STATUS swap-pending bit.
- The synthesized design is about 709,000 cells, three times the planned
  200,000 to 250,000. The weight store is 283,000 and the encoder 164,000.
  Units past 40,000 cells (weight bank, array port, encoder array, bypass,
  deskew, calibration) are not laid out whole, and paths that cross units are
  timed only by `make synth`.
- `make pnr`: `sae_quant` fails hold repair at clock-tree synthesis (worst
  -106 ps after 1,071 buffers), because the 50 ps minimum input delay of the
  SDC does not include the clock-tree delay of the launching flop. `sae_trigger`
  was stopped by the out-of-memory killer on a shared machine and not rerun.
  `link_rx`, `timing`, `link_align`, `requant`, `formatter` and `clock_ctrl`
  have not been laid out.
- Unit modules take their build as one configuration struct, so the layout
  flow cannot lay out a unit at a reduced channel or latent count.
- The upset runs use their own Verilator build with VPI and run only in the
  64/16 build on one seed. The datapath upset test excuses the first frame
  that differs within 150 cycles of a flip, because the ports do not show
  which crossing held the flop. After a reset-synchronizer flip the upset
  counters are re-read as a new baseline instead of being checked for an
  exact count.
- With Verilator seeds other than 1, most runs stop at the first clock edge
  on `a_init_alone` in `sae_weight_bank`. The testbench holds `rst_n` low from
  time zero without an edge, so the reset synchronizers keep their random
  initial value until that edge and the assertion samples it. CI runs seed 1
  only.
- A failing run stops on `$fatal` and writes no coverage file, so a cover
  point reached only by a failing run counts as missed.
- Unit testbenches take some expected addresses, widths and counts from the
  design package (`sae_pkg`) instead of their own tables. The top-level lane
  model computes its CRC itself and checks it against the C model's.
- The model re-arms a bank-swap command that arrives in the period of the
  swap cutoff, where the specification folds it into that swap, and it clears
  swap-pending at the cutoff, one period earlier than the design's STATUS
  bits. No run reads STATUS in that window or sends the command then.
- The model has no scrubber. In `top.weights_scrub_write` it corrects and
  counts the flipped word at the next access instead, which matches the
  design only once the test's write has completed.
- The specification does not state at which cycle a lane event shows in its
  counter relative to a read's AR handshake. The model is asked at the first
  RVALID cycle, so a counter read while errored frames keep arriving could
  differ by one. No current run shows such a difference.
- Layer two of the crossings before a schedule move has little slack: a
  stretch of nine added cycles uses almost all of it. The frames are kept by
  empty deskew beats during the gap and by taking an encoder result up to one
  cycle late at the frame read.
- `make ci JOBS=2` on two cores of a shared machine (load average 8 to 20
  on its 8 cores) stopped in `make test` after 91 minutes, because
  `top.upset` and `top.upset_datapath` ran past the 900 s wall-clock
  time-out. Formal, mutants and coverage were then run on their own. The
  runner now counts a run's time-out in CPU seconds (with four times as much
  wall-clock time), which has not been timed end to end. The seven upset runs
  take about 60 of the 98 core-minutes of simulation in `make test` at -O0
  with coverage, so the two-core total is expected to stay above 90
  minutes. The figures were taken before the clock-gating changes.
- `top.upset_full` in `make test-full` now uses an optimized injection build,
  which has not been run. Its 100,519-crossing figure comes from the run on
  the RTL before the schedule-move changes.
- Two mutants (M02, M29) are waived as equivalent by reasoning, without an
  eqy or mcy proof.
- A failing RTL assertion stops a run without its `RESULT:` line. The runner
  counts such a run as failed.
- The AXI write path accepts one address and data pair every two cycles.
- The top-level test accepts either OKAY or SLVERR for a write that races a
  swap, and the model takes the draining window as 60 cycles.
