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
| `dv/onnx/` | Network check against onnxruntime | 10,000 inputs, 0 differences (aac5ae9) | 10,000 | `make onnx` |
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
| `make test-full` | `make test` plus the 20,000-crossing bit-exact run, the 100,000-crossing upset and latency run, the longer variants of five upset runs (`top.*_long`), and a sweep of further seeds over `top.bitexact`, `top.first_cycle`, `top.reset_mid` and `top.upset` |
| `make onnx` | Installs onnx and onnxruntime with pip and checks the model's network against a QLinearMatMul graph on 10,000 inputs |
| `make synth` | ASAP7 synthesis of the default build with the OpenROAD flow scripts, OpenSTA at the slow and fast corners, and the netlist checks of the redundant copies (`FLOW_HOME` must be set) |
| `make gate` | The synthesized netlist in Icarus Verilog: 1,000 cycles from X with every output checked for X after reset, then a recorded top-level run replayed from seeded random flop values against the model's expected outputs, and then the RTL replay of `make gate-rtl` |
| `make gate-rtl` | The same recorded run replayed on the RTL as elaborated by Yosys, with every register without reset starting at X |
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
  and exactly one zero half-row in layer two. A STATUS read returns the
  values of the cycle in which the decoder passes it on, with the new roles
  from the cycle after the swap cutoff (`top.swap_cutoff`), and a write to the
  shadow bank is answered by the bank roles of its own pass cycle
  (`top.swap_race`).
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
- Clock gating by activity and mode: every triplicated register of three
  bits or more that is not written in every cycle is clocked only on a write
  or a mismatch, register-file words only when written and their read
  registers only when read, and the array port, maintenance pipeline, encoder
  flags, bypass groups, formatter and trigger stages only while they hold
  work.
- A clock-gate tree: a root gate per unit in calibration, deskew,
  quantization, the encoder, requantization, the weight store, the bypass,
  the trigger and the clock controller, and a gate on the timing unit's
  register file. A root opens on the unit's clock enable, work in flight, a
  register access or a copy mismatch below it (and for one cycle after the
  mismatch). Second-level gates sit ahead of the calibration and trigger
  configuration registers, the operand registers of each column group, the
  array's adder trees and accumulators, the
  requantization pipeline, the writes of each weight bank and each stage of
  the top-12 tree. Scrubs are paced from the free clock. The weight store's
  root enable takes only flops, port valid bits and the encoder enable, and
  an assertion checks that every register write below it finds it open. The link receiver,
  the timing schedule and the formatter stay on the free clock, because they
  work in every cycle. The gates and their enables are described in
  `doc/architecture.rst`.
- Slow-control responses held in a register slave or in the weight store
  are triplicated, so no single upset changes a response (`top.upset_hold`).

## Measured results

| Result | Figure | Target | Measured by |
| --- | --- | --- | --- |
| Bit-exact frames and trigger port, default build | 2,000 crossings, 0 differences | 20,000 | `make test` (`top.bitexact`) |
| Bit-exact frames and trigger port, default build | 20,380 frames, 0 differences, latency 76 on 20,102 full frames (b7dccd1) | 20,000 | `make test-full` (`top.full_bitexact`) |
| Latency from the last input word to the last frame word | 76 cycles on every full frame over 100,519 crossings in `top.upset_full`, with modes, output lanes and lane enables changing and 26 bank swaps under traffic (RTL with the clock gates, b7dccd1) | at most 80, constant over 100,000 crossings | `make test-full` (`top.upset_full`) |
| Other builds bit-exact | 32/8, 48/12, 64/12, 64/8: 1,000 crossings each, 0 differences | every build | `make test` |
| Schedule moves | earlier by 1, 9, 10, 25 and 39 cycles and later by the same, in every mode and at two to four output lanes, 64/16, 48/12 and 32/8, one frame per crossing | one frame per crossing | `make test` (`top.moves_*`, `top.clears*`) |
| Top-level runs | 78 runs in `make test` on a417ff9 and again on 20a0b23 (the RTL of this state, 1,166 s at six jobs): 76 passed, and `top.swap_move` and `top.swap_move_32_8` failed as listed in Known issues. The runs include `top.mode_phase` (64/16 and 32/8), which checks mode, output-lane, clock-enable and lane-enable writes at the one specified crossing for every handshake phase, `top.swap_race`, `top.swap_cutoff` and `top.swap_bypass` (64/16 and 32/8), which check shadow-bank writes and STATUS reads at their specified pass cycles, also when the first crossings after a swap are bypass crossings, `top.swap_clock_on` (a `CLK_EN` write just after a cutoff taken with the encoder clock off), the register sweeps in every mode and clock-enable setting (`top.registers_modes`), the idle-unit upsets (`top.upset_idle_units`), the 5% occupancy runs and the upset runs of every flop class | all | `make test` |
| Unit testbench runs | 18 of 18 pass on a417ff9 and 20a0b23 (seven testbenches, some in several builds, with their own tables of expected values) | all | `make test` |
| Upset campaign, short | 4,525 crossings, 20 flips (weight 3, configuration 5, control 5, reset synchronizer 2, gate latch 5), 4,865 frames, 0 differing output cycles, correction counters reconciled at 22 checkpoints (RTL with the clock gates) | no frame differs, every weight flip counted | `make test` (`top.upset`) |
| Upset campaign, long | 100,519 crossings, 200 flips (weight 52, configuration 34, control 47, reset synchronizer 27, gate latch 40), 100,859 frames, 0 differing output cycles, correction counters (29 and 23 expected and seen) and unit upset counters reconciled at 202 checkpoints; -O1 build 935 s, run 1,627 s (one run on b7dccd1) | no frame differs, one flip per 500 crossings, every weight flip counted | `make test-full` (`top.upset_full`) |
| Datapath upsets | 70 flips, 10 per unit in deskew, quantization, encoder, requantization, trigger, bypass and formatter, 9 frames excused within 150 cycles of their flip, no other difference among 2,455 frames over 2,115 crossings, 574 s of CPU time (5158968). The 140-flip variant excused 14 frames among 4,506 before the clock gates | only the crossing in flight may differ | `make test` (`top.upset_datapath`), 140 flips in `make test-full` (`top.upset_datapath_long`) |
| Upsets in the untriplicated flops outside the datapath units | calibration, link lane and array-port data: 30 flips, 9 frames excused, no other difference in 1,085 frames, 7 link flips counted as CRC errors (`top.upset_stream`); write-back words: 12 flips before their write, 24 corrections counted as expected, no uncorrectable count, 243 s of CPU time (`top.upset_writeback`, 5158968); maintenance codewords: 94 flips, 15 corrections, every read and both banks match the model, 285 s of CPU time (`top.upset_maint`, 5158968); response-holding flops of the register slaves, the weight store and the decoder: 126 targets, all triplicated, 126 flips while responses waited, 0 responses changed (`top.upset_hold`, c225f0f); top-12 tree: 20 flips, 3 frames excused in 977, 194 s of CPU time (`top.upset_bypass_tree`, 5158968) | only the crossing in flight may differ, weight errors corrected and counted | `make test` |
| Coverage of `rtl/` | 99.8% of lines (815/817) and 97.7% of branches (804/823), 2 exclusions, from the runs of a417ff9 (the two failing `top.swap_move` runs write no coverage file) | 90% of lines and of branches | `make coverage` |
| Cover points | 39 of 39 hit (a417ff9) | every point | `make coverage` |
| Lint | 0 warnings, Verilator `-Wall` and slang, three builds | 0 | `make lint` |
| Elaboration | no latch outside the clock gate, no loop, no undriven or multiply driven net, three builds | clean | `make elab` |
| Decoder proofs | read order, write order, DECERR placement and channel stability proved by k-induction (unbounded); reachability covered to depth 14; the clock gates are read as an ungated stand-in, so the gates and their enables are checked only in simulation | proved | `make formal` |
| Mutants | 31 of 33 caught by their own catching test, 2 waived as equivalent (a417ff9, 640 s at five jobs) | 30, at most 2 waived | `make mutants` |
| Network check against onnxruntime | 10,000 inputs, 0 differences (last run before this round's changes, which do not touch the model's network) | 10,000 | `make onnx` |
| Synthesis, default build | 695,779 cells, 106,214 um2, 124,695 flops, 6,198 latches, with every laid-out module kept as its own hierarchy; 79 minutes on a machine shared with `make ci` and a layout (a417ff9). 704,964 cells on 9e267c1 | none | `make synth` |
| Worst setup slack at WC (SS), ideal clock, no wires | a417ff9: -166.5 ps to the read-address registers of the weight register files (the address steered by the maintenance grant, reverted in 20a0b23, which was not synthesized), 0 ps to latches (met by borrowing), +751.9 ps at the clock-gating checks, +1,673.6 ps to outputs. 9e267c1: +541.0 ps to flops, +396.2 ps at the gating checks | no negative slack | `make synth` |
| Worst hold slack at BC (FF), before hold repair | +32.3 ps (+35.3 ps at WC) (a417ff9 and 9e267c1) | no negative slack after layout | `make synth` |
| Redundant copies kept by synthesis | 389 triplicated registers with 21,825 copies (7,275 bits x 3), 3 x 2 synchronizer flops, 2,066 clock gates with 6,198 latches (3 each), 52,992 weight flops (2 x 368 x 72); the check passes (a417ff9) | every copy | `make synth` |
| Unit port budgets | Each port of a laid-out unit now has its own budget (`syn/budgets.tcl`, derived by `scripts/derive_budgets.py` from the netlist of 9e267c1 so that both sides of every port keep the same margin), read by the layout SDC and checked both ways by `make synth`. On 9e267c1 the table passes by construction (smallest margins 51.0 ps far side and 58.9 ps near side), and the uniform 500 ps budget fails 21,068 bits on 128 buses. On a417ff9 263 bits on 20 buses fail: 89 on the read-address path reverted in 20a0b23, 19 on four new encoder ports that the table does not list, and two buses by 2.7 ps and 0.8 ps | no port over budget | `make synth` |
| Layout at 400 MHz, WC and BC | On the RTL with the clock gates: `link_lane` (1,739 cells, WC setup +641.1 ps, BC hold +40.5 ps), `weight_counters` (1,761, +507.8, +42.5), `quant` (3,853, +544.9, +33.8), `link_align` (3,868, +165.8, +46.8), `timing` (3,983, 0.0 at a borrowing gate latch, +39.1), `axil_decoder` (5,377, +340.8, +37.2), `encoder_column` (5,877, +454.4, +48.9), `clock_ctrl` (6,937, +242.2, +38.6), `trigger` (7,398, +176.0, +38.2) and `link_rx` (26,186, +213.2, +27.5). Parts of the units past 40,000 cells: `csr_slave` (271, +1245.8, +37.8), `secded_dec` (523, combinational, +737.4, +93.5), `encoder_seq` (1,032, +264.1, +37.3), `encoder_hidden` (2,957, +448.0, +42.7), `regfile` at 16 words (3,507, +630.6, +54.6), `zero_sup` (5,441, +1378.8, +39.3), `sort8` (6,977, +1083.4, +40.7), `top_merge` (13,907, +963.0, +39.1; 83199f4, whose RTL of this part is unchanged here). Every net routed, 0 DRC, no negative slack at WC or BC. These ran with 500 ps on every port. With the per-port budgets of `syn/budgets.tcl`: `encoder_out` (8,471 cells, WC setup +180.8 ps, BC hold +41.0 ps, 288bd03) and `secded_dec` (+70.4 ps at WC, 293a0e4). `encoder_seq`, `encoder_hidden` and `encoder_column` are on the RTL before this round's registered reads and operands | every unit routed, 0 DRC, no negative slack | `make pnr` |
| Gate-level run of the netlist | passes on the 9e267c1 netlist (gate tree): 1,000 cycles from X with every output known after reset, then `top.bitexact` over 100 crossings (4,883 cycles) bit-exact from seeded random flop values, and the same recording on the RTL from X; 33 minutes on a loaded machine. It passed on b7dccd1 before | bit-exact, every control output known after reset | `make gate` |
| Power at 5% occupancy, encoder mode | 49.5% of full occupancy (26.28 mW against 53.12 mW, exact 5% and 100% channel occupancy, 200-crossing windows, TT corner, ideal clock, 9e267c1 netlist with the gate tree); 65.8% on b7dccd1 with the mixed pattern, 75.7% before the clock gates | at most 45% | `make power` |
| Power in zero suppression against encoder mode | 21.9% (11.62 mW against 53.12 mW, full occupancy, 9e267c1 netlist); 37.3% on b7dccd1 | at most 30% | `make power` |
| `make ci` duration | On a417ff9 with five jobs on 8 cores shared with a synthesis, a layout and a gate-level run (load average 9 to 15): lint 60 s, elab 66 s, `make test` 34.0 minutes (5,811 CPU seconds of builds, 1,884 of runs), formal 135 s, mutants 640 s, coverage 3 s, 49.1 minutes (2,945 s) in all. On c6767b6 with six jobs on 8 cores shared with a synthesis and a layout (load average 5 to 10): lint 62 s, elab 66 s, `make test` 33.5 minutes (7,310 CPU seconds of builds, 2,263 of runs), then formal 97 s and mutants 18.4 minutes at four jobs, about 55 minutes in all. Earlier figures: 25.7 minutes (1,543 s) for `.ci/run` on the CI machine at 632dbf9, whose core count was not recorded (`.ci/run` now prints it); 70.5 minutes (4,228 s) for `make ci` in `.ci/run` on ef638d6 with three jobs, on 8 cores shared with five layouts and a synthesis; 46.5 minutes for `.ci/run` on 8 cores of a machine loaded by three gate-level replays and a layout (7461a48). On 2 cores of a loaded machine, 107 minutes summed over the stages (lint 41 s, elab 88 s, test 89 min, formal 79 s, mutants 13.7 min, coverage 3 s) with two upset runs stopped at their time-out, before the clock gates. `make ci JOBS=2` on two cores at 5158968 (load average 14 to 24) was stopped in `make test` after 40 minutes, with lint at 104 s and elab at 124 s. On c225f0f with eight jobs on 8 cores, shared with a layout and other test runs (load average 6 to 12), lint took 60 s, elab 61 s and `make test` 33.5 minutes (4,776 CPU seconds of builds and 6,011 of runs), and formal (72 s) and mutants (about 17 minutes at six jobs) ran afterwards, about 54 minutes in all. On 3caf496, which compiles the model at -O1, `make ci JOBS=2` under `taskset -c 6,7` (load average 11 to 14) ran lint in 63 s and elab in 66 s and was stopped in `make test` after 39 minutes with one of six top-level builds done; a two-core figure is only predicted (see Known issues) | 30 min on 8 cores, at most 80 min on 2 | `make ci` |

## Release state

This state is not named release 1.0. A release must have every feature of
the requirements, no known data corruption or hang, and every check run on
its own RTL. Still open are the power ratio at 5% occupancy (missed after
two attempts, 49.5% against at most 45%), a synthesis of this state's RTL
with no negative slack and the port budgets derived from it, the layouts of
`requant`, `formatter`, `weight_maintenance`, `weight_csr` and of the glue
of the units past 40,000 cells, new layouts of every unit with its own
budgets, `make power`, `make gate` and `make test-full` on the RTL of this
state, the failing `top.swap_move` runs, and the CI time on two cores.

## Known issues

Each line is one issue and its reason.

- The power ratio at 5% occupancy is missed after two attempts at the gate
  structure. On the gate tree (`make power` on the 9e267c1 netlist) the
  block draws 26.28 mW at 5% occupancy against 53.12 mW at full occupancy,
  49.5% (target at most 45%), while zero suppression meets its target at
  21.9% (11.62 mW). The encoder and the weight store follow the occupancy
  (45% and 36% of their full power), but about 8.7 mW of the 5% window does
  not: requantization (3.14 mW, the same as at full occupancy, because the
  biases make every hidden and latent sum nonzero whatever the input), the
  link receiver (1.93 mW), calibration (1.38 mW), deskew (1.23 mW) and the
  formatter (1.04 mW). The breakdown is in `doc/verification.rst`. The
  figures take the clock as ideal, so clock buffers and wires are left out.
  The RTL of this state changed after 9e267c1 (the weight store's root
  enable and the encoder's registered reads and operands) and was not
  measured again. `make power` took 6,084 s on a loaded machine.
- `sae_unit_gate` keeps a root open one cycle after a copy mismatch,
  because the refresh and write checks of `sae_tmr_reg` sample on the gated
  clock. Sampling those checks on the free clock would make that cycle
  unnecessary. In encoder mode the encoder's root never shuts, and the
  deskew root is open in almost every cycle while the schedule runs. With
  `SCRUB` at its reset value of 2 the weight store's root is open nearly all
  the time in bypass modes (3 is the largest value that still scrubs both
  banks within 250 crossings, 221). The weight store's root now also stays
  open for two to three cycles after the last array read, because its
  enable takes only registered terms.
- `top.upset_datapath` flips a datapath flop only while the root gate of
  its unit is open, and skips the flip if the root stays shut for 1,000
  cycles. A flop under a shut root keeps its flip until the unit runs again,
  and the hold check of a gated register then reports it long after the
  testbench's assertion window. With the 70 flips of `make test` (db70fa0)
  the bypass got 6, the encoder, requantization and trigger 4 each, and 22
  flips were skipped, so those units receive fewer datapath flips than
  before. Second-level gates (the array tree, the deskew words) are not
  checked this way.
- The energy bus into the deskew register files still drops to zero on a
  zero word, because the lane beat carries no zero flag, and the link
  receiver loads zero words into its energy register.
- Started from X, the netlist's frames turn X in encoder mode, but the RTL
  does not depend on power-up state. `make gate-rtl` replays `top.bitexact`
  on the RTL (elaborated by Yosys) with every register without reset at X,
  and it matches the model over all 4,890 cycles. Synthesis folds the
  first-operation clear of the column accumulators into the adder, so a sum
  bit becomes a term such as `acc_q | ~acc_q` of an accumulator bit not yet
  loaded since power-up, which is always 1 in silicon but X in simulation.
  The X then reaches the hidden values, the weight read enables and the
  array port's write-back, and puts X into stored words in simulation only,
  because a write-back only returns the corrected copy of the word just read.
  The netlist is therefore checked from X over reset alone and compared from
  a seeded random start.
- `make synth` on a417ff9 fails setup at WC by 166.5 ps on the read
  addresses of the weight register files. That state steered each bank's
  address by the maintenance read enable, which follows the maintenance
  grant and the encoder's clock enable, through one multiplexer that drives
  160 loads. 20a0b23 steers each file's address by the array's read enable
  again, which now follows the encoder's registered read request, and no
  synthesis has run on it. From the arrival of the register files' `rd_en`
  on a417ff9 (1,373.5 ps) we expect a positive margin of several hundred
  picoseconds, but that is an estimate. On 9e267c1 the smallest margin was
  +396.2 ps at the weight store's root gate, which the registered root
  enable raised to +751.9 ps on a417ff9. All margins take an ideal clock
  and no wires, and a unit-by-unit layout does not time paths between
  units.
- The synthesized design is about 696,000 cells, three times the planned
  200,000 to 250,000. The weight store is 264,000 and the encoder 172,000
  (a417ff9).
  Units past 40,000 cells (weight bank, array port, encoder array, bypass,
  deskew) are not laid out whole, and paths that cross units are timed only
  by `make synth`.
- The decoder proofs of `make formal` read an ungated stand-in of
  `sae_clock_gate`, because the single-clock flow cannot take the gate's
  derived clock and the multiclock flow rejects the latch path. The gates of
  the decoder's triplicated registers and their enables are therefore checked
  only in simulation (`a_write`, `a_refresh` and the bound decoder checker).
- The port budgets of the unit layouts come from one netlist (9e267c1)
  and are not yet a sound split of the RTL of this state. `make synth` on
  a417ff9 finds 263 port bits on 20 buses over their budgets: 89 on the
  read-address path that 20a0b23 reverts, 19 on four new encoder ports
  (`act_next` of the quantizer, the sequencer's `hidden_next_*_nonzero` and
  the hidden buffer's `rd_en`) that the table does not list, so they keep
  500 ps, and two buses by 2.7 ps and 0.8 ps. The table must be derived
  again from a synthesis of the final RTL, and every layout whose budgets
  then change must be run again. Every unit layout listed under Measured
  results ran with the uniform 500 ps budget, before the table existed,
  so none of them has been checked against its new budgets yet, except
  `secded_dec` (+70.4 ps at WC on 293a0e4). A path that runs through glue
  logic between two units is held only by the far-side check, not matched
  between the two layouts, and a path straight through a unit (the SECDED
  decoder) gets the period less both budgets in its layout.
- `top.swap_move` and `top.swap_move_32_8` fail (listed in
  `dv/known_issues.txt`). The weight store releases the old bank a fixed 59
  cycles after a swap cutoff (15 with the encoder clock off), and the
  assertions of `sae_weight_swap` require that no read of an old crossing
  comes within six cycles of the release. The runs apply a move to a later
  schedule right after the first period on the new bank, with one to nine
  added cycles. With nine, the last old-crossing reads move to about C+54
  and later, and `a_no_late_old_read` stops the run. In a copy of the
  testbench with assertions switched off, three such rounds matched the
  model in every frame, STATUS read and write response, so the old bank is
  still read correctly, but with less margin before its release than the
  design requires of itself. Rounds with one to eight added cycles, and with
  nine one period later, pass.
- The specification does not say which release cycle applies when the
  encoder clock really starts or stops between a cutoff and its release
  (for example a MODE write into encoder mode that takes effect within 15
  cycles after the cutoff). The model takes the state of the cutoff cycle,
  and no run covers that case. `top.swap_clock_on` sets `CLK_EN` bit 2 in
  C+1 to C+16 after a cutoff taken in a bypass mode, where the encoder clock
  stays off, and passes.
- The model takes writes to MODE, OUT_LANES, LANE_EN, CLK_EN and SWAP,
  reads of the three STATUS registers and the shadow-bank writes of the swap
  races at their pass cycles. Every other access still reaches the model in
  the first cycle of its response, so a test that times such an access
  against a read-out or a swap would need to mark it as timed.
- Every class of flop now receives upsets. The checks of the untriplicated
  flops outside the datapath units follow our reading of the specification,
  whose list of datapath flops names neither the calibration pipeline nor
  the link lanes and which says nothing about the response hold registers of
  the register slaves. The response payloads of the register slaves and of
  the weight store are now triplicated, and `top.upset_hold` flips every
  flop that holds a waiting response and requires every response unchanged.
  On 83199f4, before this change, 39 of 40 flips into the slaves' hold
  registers and 1 of 4 into the weight store's read data changed a response.
  Port data flips seldom reach a frame (2 of 50 in a
  150-flip stream run), so that class is weakly covered, and
  `top.upset_stream_full` has not been run. The upset runs switch every
  assertion off for the two edges after a flip, and for the 150-cycle window
  after a top-12 tree flip, because the hold assertions of gated registers
  and `a_top_ready` report the flip itself and Verilator 5.052 applies
  `$assertoff` to the whole model whatever its scope. Link word flips run
  with every assertion on.
- `make pnr` misses four units that fit the flow. `formatter` was stopped
  in detailed routing by the out-of-memory killer at 8.4 GB on its first
  attempt, while five layouts shared the machine, and its second attempt
  (on ff8c577, with the budget table) was stopped for
  time in detailed routing, with 5,859 violations at 80% of the first pass
  after 47 minutes and no negative slack after clock-tree synthesis.
  `weight_maintenance` stopped at pin placement on its first attempt, and
  `weight_csr` had not finished its detailed routing after 3.5 hours. Both
  now have a die sized by their ports, and a run through global routing
  found no overflow, but neither was laid out again. `requant` was started
  at the end of this round and had not finished when this state landed.
  The units past 40,000 cells are covered only by their laid-out parts:
  the glue of the weight store, banks and array port (the array port is
  about 35,000 cells of its own logic), `sae_deskew` (50,000 cells, no part
  is a module) and `sae_calib` are not laid out (`doc/layout.rst` lists
  them). Port delays in layout are measured from the clock pin of one of the
  unit's own ungated flops, so the launching neighbour is taken to sit on
  the same clock tree.
- Unit modules take their build as one configuration struct, so the layout
  flow cannot lay out a unit at a reduced channel or latent count.
- The upset runs use their own Verilator build with VPI and run only in the
  64/16 build. The datapath upset test excuses the first frame
  that differs within 150 cycles of a flip, because the ports do not show
  which crossing held the flop. After a reset-synchronizer flip the upset
  counters are re-read as a new baseline instead of being checked for an
  exact count.
- `make test` runs seed 1 only. `make test-full` adds seeds 2 to 12 of
  `top.bitexact` (2,000 crossings each), seeds 2 to 4 of `top.first_cycle`
  and `top.reset_mid`, and seeds 2 and 3 of `top.upset`. All passed in one
  run each on 632dbf9. The upset seeds use the -O1 build of `make test-full`.
- A failing run stops on `$fatal` and writes no coverage file, so a cover
  point reached only by a failing run counts as missed.
- Unit testbenches take types, internal port widths and the configuration
  struct from `sae_pkg`, and every expected address, reset value, count,
  field width and latency from their own tables. The decoder's bound checker
  still takes the child of an address from `csr_decode` and its queue depth
  from the configuration struct, so it would share an error in them.
  `unit.axil` checks both against its own table. The top-level lane model
  computes its CRC itself and checks it against the C model's.
- The model has no scrubber, because the specification gives only its rate,
  not which word it reads in which cycle. In `top.weights_scrub_write` the
  model corrects and counts the flipped word at the next access instead,
  which matches the design only once the test's write has completed.
- The specification does not state at which cycle a lane event shows in its
  counter relative to a read's AR handshake. The model is asked at the first
  RVALID cycle, so a counter read while errored frames keep arriving could
  differ by one. No current run shows such a difference.
- Layer two of the crossings before a schedule move has little slack: a
  stretch of nine added cycles uses almost all of it. The frames are kept by
  empty deskew beats during the gap and by taking an encoder result up to one
  cycle late at the frame read.
- `make ci JOBS=2` is not yet shown to finish within 80 minutes on two cores.
  We predict that it does not yet. With the build and run factors of the
  -O1 model below applied to the last full pass (c225f0f, 4,776 s of CPU
  time in builds and 6,011 s in runs), `make test` needs about 6,700 s of
  builds and 2,300 s of runs, at least 75 minutes on two cores, before
  `make mutants` (not measured on two cores) and about 4 minutes of lint,
  elab and formal (63 s and 66 s of wall time and 122 s of CPU time on
  3caf496 under `taskset -c 6,7`, load average 11 to 13). The run factor is taken from
  `top.bitexact` and `top.swap_race` and has not been measured on the upset
  runs. We started `taskset -c 6,7 make ci JOBS=2` on 3caf496 at 10:06 (load
  average 11 to 14) and stopped it 39 minutes in. Lint had taken 63 s and
  elab 66 s. In `make test` the 64/16 build was done (864 s of CPU time,
  1,581 s of wall time, fresh compiler cache), the upset and 32/8 builds
  were under way and no run had finished, since our jobs got about half of
  each core. Each of the six top-level builds compiles one coroutine of
  309,000 lines (25 MB of C++) made from the testbench's initial block,
  because Verilator inlines the testbench tasks at each call site, and that
  file alone takes about 250 s of CPU time at -O0. The bus, image and
  scenario helpers now live in a class inside `tb_top`, whose methods are
  compiled once, so the coroutine is about 103,000 lines. With ccache off
  and two jobs on the loaded machine, the 64/16 build fell from 438 to 301
  CPU seconds and the upset build from 976 to 678. The class first changed
  the stimulus of `top.upset`, because a wait on an argument inside a class
  method resumed in a different order. The helpers now wait on a module
  counter, and `top.upset` with seed 1 gives the same bus trace, flips and
  summary as before the move. No two-core `make ci` has been run with it.
  On 5158968 we ran it
  with `taskset -c 6,7` on the shared machine (load average 14 at the start
  and 24 when we stopped it after 40 minutes, so that the changed upset runs
  could be checked in the time left). Lint took 104 s and elab 124 s. In
  `make test` the 64/16 build took 475 s of CPU time (1,111 s of wall time)
  and the upset build 751 s of CPU time (1,651 s), of which 133 s is
  Verilator itself, and the 32/8 build was under way. Other work on the
  machine left our jobs about half of each core, so wall time ran at about
  twice CPU time. An earlier two-core run, before the clock gates, stopped
  in `make test` after 91 minutes, and `.ci/run` took 46.5 minutes on 8
  loaded cores, so neither the two-core nor the 8-core aim is shown to be
  met.
- The builds take a large share of `make test`. One generated file of each
  top-level testbench (about 239,000 lines, most of the testbench's timed
  code) compiles alone on one core, for at least 4.5 minutes of CPU time in
  the 64/16 build, so the runner starts every build ahead of every run to
  fill the other cores. The upset runs are also slower than the figures in
  `doc/verification.rst`, which predate the clock gates:
  `top.upset_writeback` took 243 s of CPU time with 12 rounds on 5158968,
  against 181 s with 24 rounds before. Six upset runs (`top.upset_probe`,
  `top.upset_merge`, `top.upset_bank_tag`, `top.upset_reset_sync`,
  `top.upset_word_gate` and `top.upset_hold`) take no length plusarg, so CI
  runs them at full length. `top.upset_probe` took 233 s of CPU time and
  `top.upset_merge` 251 s (RTL and testbench of 5158968). `top.upset` keeps
  its 4,000 crossings, because its swap takes effect only at the orbit wrap.
- `top.upset` ran past the runner's 900 s CPU time-out on 5158968 (898.6 s
  of CPU time in 1,187 s, load average 10 to 13), so its row now sets
  `+timeout=1800`. The campaign itself is unchanged, and no run with the
  longer time-out has finished yet.
- Top-level builds compile the model at -O1 and only the file that holds
  the testbench's initial process (one coroutine of about 103,000 lines
  since the class move, 309,000 before it) at -O0, and `make test-full` shares the upset build of `make test`. With
  `python3 scripts/run_tests.py --jobs 2 --coverage` under `taskset -c 6,7`
  and ccache off, the 64/16 build took 530 s of CPU time at -O0 (3214705,
  load average 4 to 15) and 796 s with the model at -O1 (3caf496, load
  average 12 to 16). On these builds `top.bitexact` took 88 s and 36 s of
  CPU time and `top.swap_race` 149 s and 55 s. At -Og the build's make took
  669 s instead of 795 s, but `top.swap_race` ran 78 s against 57 s at -O1,
  so -O1 does better over a pass. clang 14 at -O0 passed 12 GB of memory on
  the coroutine file after 3.5 minutes of CPU time, so we stopped it and
  kept gcc. The other top-level builds and the upset runs have not been
  measured on their own with this change.
- Two mutants (M02, M29) are waived as equivalent by reasoning, without an
  eqy or mcy proof.
- A failing RTL assertion stops a run without its `RESULT:` line. The runner
  counts such a run as failed.
- The AXI write path accepts one address and data pair every two cycles.
