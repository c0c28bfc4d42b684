# Sigtuna-AE

Sigtuna-AE is a radiation-tolerant neural trigger block for a calorimeter
front-end ASIC, written in SystemVerilog for ASAP7 at 400 MHz. In every bunch
crossing (ten clock cycles) it takes 64 channel energies on eight 16-bit input
lanes, calibrates and quantizes them, runs a 64-32-16 INT8 encoder on a
time-multiplexed 256-MAC array, scores the latent and sends one CRC-protected
frame, 62 cycles after the crossing's last input word. Weights are held in two
SECDED banks, control state and configuration are triplicated, and slow control
is an AXI4-Lite target with ordered responses.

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

The interface specification, the architecture, the design review, the
verification method, the implementation and the layout are described in the
documents under `doc/`. Software takes the register map from `sw/sae_regs.h`.

## Features

- Link receiver with word lock per lane, slip and relock, CRC and lost-word
  checks, and alignment of the schedule to the latest lane within a
  four-crossing window.
- Schedule moves in both directions with one frame per crossing, where a move
  to an earlier schedule sends the crossings that no longer fit as short
  flagged frames (`top.moves_*`, `top.clears*`).
- Calibration, deskew and quantization with a shared exponent, in the 64, 48
  and 32-channel builds.
- An 8 x 32 MAC array with operand gating, layer two of each crossing in the
  next period with bias words read ahead, and four-stage requantization (round
  half to even) of sixteen outputs per cycle, in the 16, 12 and 8-value latent
  builds.
- Weight store with two SECDED banks, corrected reads with write-back,
  scrubbing in every mode, staged repair of uncorrectable words and a bank
  swap at the orbit wrap (`top.swap_*`, `top.weights_*`).
- Trigger with a score, two thresholds, a data-independent prescaler and rate
  counters, plus zero-suppression and top-12 bypass formats.
- Output frames on two to four lanes with CRC at a fixed latency of 62 cycles.
- Configuration written while crossings flow applies to whole crossings from
  a crossing that the interface specification gives for every register, and
  the `op_` runs compare every frame after such writes with the model.
- AXI4-Lite decoder with ordered responses and DECERR in queue position, proved
  at queue depth 2 by `make formal` and checked by bound SVA in simulation.
- Triplicated control state and configuration with voter refresh, three reset
  synchronizers and clock gates with three voted enable latches. Single-bit
  upsets are injected into every class of state at the top level
  (`top.upset*`).
- A root clock gate per unit and second-level gates on register files, array
  groups and pipeline stages, so idle logic is not clocked.

## Folders

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/sae.f` for the whole design) |
| `dv/model/` | C reference model and its DPI layer |
| `dv/tb/` | Top-level testbench and its list of runs (`tests.txt`) |
| `dv/unit/` | Unit testbenches |
| `dv/axil/` | SVA checker of the slow-control decoder, bound in simulation |
| `dv/upset/` | Upset target generator and VPI injector |
| `dv/coverage/` | Cover points, coverage settings and exclusions |
| `dv/gate/` | Gate-level replay testbench and power script |
| `dv/activity/` | Gate openings and flop toggles of the power windows on the RTL |
| `dv/onnx/` | Network check against onnxruntime |
| `dv/mutants/` | Mutant table and waived survivors |
| `formal/` | SymbiYosys proofs of the slow-control decoder and of the equivalent mutant |
| `lint/` | Verilator and slang settings and waivers |
| `syn/` | Synthesis settings, SDC, port budgets, STA and reset-tree scripts and unit layout settings |
| `scripts/` | Tool wrappers and report checks |
| `sw/` | C register header |

## Running the checks

`make ci` runs lint, elab, test, formal, mutants and coverage in that order,
and `.ci/run` installs the missing tools and calls it. The other targets run
outside CI.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the 64/16, 48/12 and 32/8 builds |
| `make elab` | Yosys on the three builds, failing on a latch outside `sae_clock_gate`, a loop or a badly driven net |
| `make test` | Model self-test, then the unit testbenches and the top-level runs of `dv/tb/tests.txt` on seed 1, with assertions and coverage |
| `make formal` | SymbiYosys proofs of the decoder and of mutant M02's equivalence |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` against its catching test |
| `make coverage` | Merges the coverage of `make test` and checks lines, branches and cover points |
| `make format` | `verible-verilog-format --verify` on every file of `rtl/`, failing on any difference or a missing Verible |
| `make test-full` | `make test` plus the `full:` runs (20,000-crossing bit-exact run, 100,000-crossing upset run, long upset variants, further seeds) |
| `make onnx` | Checks the model's network against onnxruntime on 10,000 inputs |
| `make synth` | ASAP7 synthesis of the 64/16 build, OpenSTA at WC and BC, netlist and port budget checks, and the reset release timed on a copy of the netlist with buffered reset trees (`FLOW_HOME` must be set) |
| `make gate` | Gate-level replay of a recorded `top.bitexact` run on the netlist, then `make gate-rtl` |
| `make gate-rtl` | The same replay on the RTL with every register without reset at X |
| `make power` | Three power windows on the netlist with OpenSTA `report_power` |
| `make pnr` | Unit-by-unit layout with the OpenROAD flow (`PNR_UNITS` picks units) |

## Measured results

The `rtl/` and `dv/` of 078ffcd are those of the current state, and its
`make ci` ran on a clean clone of it. 61984ef has the same `rtl/`, and
`make synth`, `make gate` and `make power` ran on it. The unit layouts ran on
several commits with the same module files (see the layout document). Rows
that name d00f499 or an earlier commit ran on RTL whose deskew buffer closed a
slot by the BX of the last full check rather than slot by slot, so they stand
for that RTL.

| Result | Figure | Target | Make target | Commit |
| --- | --- | --- | --- | --- |
| Top-level runs | 143 of 143 pass, in 64/16, 48/12, 32/8, 64/12 and 64/8 | all pass | `make test` (in `.ci/run`) | 078ffcd |
| Unit testbench runs | 18 of 18 pass, with counters preloaded near `0xFFFFFFFF` in the control, link and weight-store testbenches | all pass | `make test` (in `.ci/run`) | 078ffcd |
| Further-seed and long runs | 27 of 27 `full:` runs pass, with the 151 runs of `make test` | all pass | `make test-full` | d00f499 |
| Bit-exact frames, 64/16 | 20,380 frames, 0 differences | 20,000 crossings | `make test-full` (`top.full_bitexact`) | d00f499 |
| Bit-exact frames, other builds | 32/8, 48/12, 64/12 and 64/8, 1,000 crossings each, 0 differences | every build | `make test` (in `.ci/run`) | 078ffcd |
| Latency | 62 cycles in all 362,791 latency checks of the top-level runs of `make test-full` | at most 80, constant | `make test-full` | d00f499 |
| Configuration written in flight | 410 change windows of `PED`, `GAIN`, `QOFFSET`, `ZS_THR`, `THR_HI`, `THR_LO` and `PRESCALE` at every phase and with lanes far apart, 99 threshold windows around schedule moves and 36 `LOCK_GOOD` and `LOCK_BAD` writes at the lane verdicts, 9,613 frames after the writes compared with the model, 0 differing | every frame as the specification gives it | `make test` (`top.op_*_flight*`) | d2e159c |
| Upset campaign, long | 200 flips over 100,579 crossings, 0 differing output cycles in 100,921 frames, counters reconciled at 202 checkpoints | no frame differs, every weight flip counted | `make test-full` (`top.upset_full`) | d00f499 |
| Line coverage of `rtl/` | 99.7% (879 of 882) | 90% | `make coverage` (in `.ci/run`) | 078ffcd |
| Branch coverage of `rtl/` | 97.8% (870 of 890) | 90% | `make coverage` (in `.ci/run`) | 078ffcd |
| Cover points | 39 of 39 hit | every point | `make coverage` (in `.ci/run`) | 078ffcd |
| Lint and elaboration | 0 warnings, no latch outside the clock gate, no loop, three builds | clean | `make lint`, `make elab` (in `.ci/run`) | 078ffcd |
| Verible formatting | 66 of 66 files of `rtl/` match | every file | `make format` | 078ffcd |
| Decoder proofs | order, DECERR placement and stability proved unbounded, mutants M02 and M41 proved equivalent | proved | `make formal` (in `.ci/run`) | 078ffcd |
| Mutants | 40 of 42 caught, M02 and M41 waived and proved equivalent (39 drawn rows and 3 written by hand, after one drawn row left with its line) | 30 faults, at most 2 waived | `make mutants` (in `.ci/run`) | 078ffcd |
| Network against onnxruntime | 10,000 inputs, 0 differences | 10,000 inputs | `make onnx` | 808f204 |
| Cells and area, 64/16 | 762,706 cells, 114,237 um2 | none | `make synth` | 61984ef |
| Worst setup slack at WC, ideal clock, no wires | +756.1 ps to flops, 0 ps to latches (time borrowing), +791.1 ps at the clock-gating checks | no negative slack | `make synth` | 61984ef |
| Worst hold slack at BC, before repair | +32.3 ps | no negative slack after layout | `make synth` | 61984ef |
| Unit port budgets | 0 ports over budget and every path through a unit fits, 414 instances of 40 laid-out modules | none over | `make synth` | 61984ef |
| Reset release, ideal clock, no wires | recovery +2,055.3 ps at WC, removal +68.9 ps at BC over 29,391 reset pins, each reset at every unit's reset ports by 371.0 ps at WC against their 500 ps budget, on buffered reset trees | no negative slack, every unit's budget held | `make synth` | 61984ef |
| Unit layouts | 39 of 40 units and parts pass with the current SDC and budget table, with 0 DRC, every net routed and no negative slack at WC or BC. `weight_csr` misses WC setup by 39.4 ps after two attempts | every unit, no negative slack at WC or BC | `make pnr` | 808f204 to 61984ef, see the layout document |
| Gate-level replay | bit-exact over 4,883 cycles from a seeded start, every output known in the 1,000-cycle replay from X, and the RTL replay from X bit-exact | bit-exact, every output known after reset | `make gate` | 61984ef |
| Power at 5% occupancy | 44.4% of full occupancy (23.21 mW against 52.23 mW), ideal clock | at most 45% | `make power` | 61984ef |
| Power in zero suppression | 20.0% of encoder mode (10.42 mW), ideal clock | at most 30% | `make power` | 61984ef |
| CI duration | 3,086 s for `make ci` with three jobs, beside unit layouts and `make power`, so not a figure of a quiet machine | half an hour | `.ci/run` | 078ffcd |

## Release state

This state is not named release 1.0. Its RTL has every feature of the
requirements and no known data corruption or hang, and `make synth`,
`make gate` and `make power` pass on its netlist. A release must also pass
`make pnr` for every unit and part with the current constraints and budget
table, which 39 of 40 do. `weight_csr` misses WC setup after two attempts.

## Known issues

- Each reset synchronizer's second stage takes the majority of the three first stages, so the first stages lose one gate delay of the period to settle, because the copies must release on one edge.
- The block's reset release is timed in `make synth` on balanced buffer trees with an ideal clock and no wires, so the 129 ps left at the unit reset ports must also cover wires and skew that only a layout of the whole block shows.
- `weight_csr` misses WC setup by 39.4 ps in the better of its two layout attempts on the current RTL, because `array_quiet` (due at 980 ps) runs straight through to `maint_read_valid` (required 1,330 ps before the edge).
- `quant`, `trigger`, `calib`, `timing` and the requantization parts are laid out without CRPR, because OpenROAD's timing engine stops in its CRPR or latch search under the borrowing of a clock-gate latch, so their slacks are pessimistic.
- The power ratios of `make power` take an ideal clock with no clock tree or wires, so clock-tree power common to both windows can still move the 5% ratio over 45%.
- The slacks of `make synth` take an ideal clock and no wires, so they hold only where the unit layouts confirm them.
- The block is 762,706 cells, three times the early estimate of 200,000 to 250,000, because the weight store, the encoder and requantization hold most of the state and arithmetic.
- The calibration unit reports a copy mismatch to its upset counter one cycle after it happens, because the mismatch tree of its configuration copies is too slow for the counter's port budget.
- The decoder proofs read an ungated stand-in of `sae_clock_gate`, because the formal flows cannot take its latch and derived clock, so the decoder's gates are checked only in simulation.
- The proof that mutant M02 is equivalent ties the decoder's three reset inputs together, because the proof with free resets takes about two minutes on a loaded machine.
- Mutants M36 to M46 were drawn from one file each rather than across their unit, because each draw that added them was given one new or changed file.
- `top.upset_datapath` skips 23 of its 70 flips, those under a shut gate, because the gated hold checks would report such a flip late.
- The upset runs switch every assertion off for two edges after a flip, because Verilator 5.052 applies `$assertoff` to the whole model.
- The netlist started from X gives X frames in encoder mode, because synthesis folds the accumulator clear into the adder as `acc_q | ~acc_q`, so `make gate` compares from a seeded start.
- `sae_unit_gate` keeps a root open one cycle after a copy mismatch, because the checks of `sae_tmr_reg` sample on the gated clock.
- The weight store's root is open nearly all the time in bypass modes with `SCRUB` at its reset value of 2, because the scrubber reads a word every `SCRUB` cycles through it.
- The energy bus into the deskew register files switches to zero on every zero word, because the lane beat carries no zero flag.
- The layout flow cannot lay out a unit at a reduced channel or latent count, because unit modules take their build as one configuration struct.
- Six assertions of the bypass reach into its parts by hierarchical name (`u_input`, `u_booking`), because they must keep sampling on the free clock after the move of that logic into the parts.
- When a `LOCK_GOOD` write in effect just after a CRC word makes the model lock a lane two cycles late, it also starts the alignment two cycles late, because it decides the lock again rather than judging the frame later, so a frame that another lane delivers in those cycles could start it differently from the design, which no run has shown.
- The AXI write path accepts one address and data pair every two cycles, because AW and W are first taken into holding registers.
- In `top.swap_window_clock`, crossings read out while `CLK_EN` bit 2 was clear are compared in their header and CRC only, because the specification leaves their payload undefined.
- `a_no_old_read_after_release` counts its six cycles on the gated store clock, so a read long after a release that stops that clock would be checked against a stale crossing, which no run has shown.
- A budget table derived again can tighten entries of unchanged units by up to 150 ps, because their synthesis varies slightly with other modules, so their layouts must then run again.
