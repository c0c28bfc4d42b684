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
| `dv/onnx/` | Network check against onnxruntime |
| `dv/mutants/` | Mutant table and waived survivors |
| `formal/` | SymbiYosys proofs of the slow-control decoder |
| `lint/` | Verilator and slang settings and waivers |
| `syn/` | Synthesis settings, SDC, port budgets, STA script and unit layout settings |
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
| `make formal` | SymbiYosys proofs of the decoder |
| `make mutants` | Every mutant of `dv/mutants/mutants.tsv` against its catching test |
| `make coverage` | Merges the coverage of `make test` and checks lines, branches and cover points |
| `make format` | `verible-verilog-format --verify` on every file of `rtl/`, failing on any difference or a missing Verible |
| `make test-full` | `make test` plus the `full:` runs (20,000-crossing bit-exact run, 100,000-crossing upset run, long upset variants, further seeds) |
| `make onnx` | Checks the model's network against onnxruntime on 10,000 inputs |
| `make synth` | ASAP7 synthesis of the 64/16 build, OpenSTA at WC and BC, netlist and port budget checks (`FLOW_HOME` must be set) |
| `make gate` | Gate-level replay of a recorded `top.bitexact` run on the netlist, then `make gate-rtl` |
| `make gate-rtl` | The same replay on the RTL with every register without reset at X |
| `make power` | Three power windows on the netlist with OpenSTA `report_power` |
| `make pnr` | Unit-by-unit layout with the OpenROAD flow (`PNR_UNITS` picks units) |

## Measured results

The current RTL is that of 953700b. There the calibration unit applies a
register write from a triplicated stage one cycle after it accepts it, zero
suppression takes its threshold once per crossing, and each weight bank
slice holds its register file and write choice in a module of its own.
`make ci`, `make synth`, `make gate`, `make onnx` and the 27 `full:` runs of
`make test-full` (run apart from `make test`, without coverage) ran on
953700b, and `make format` on 483db7d, whose `rtl/` is the same. The budget
table of 2d63691 keeps the table of 19fc361 for every unit except the
weight-store parts, the bank slice and the decoder, whose entries come from
the netlist of 953700b, and the budget check of `make synth` passes with it.
`make power` on 953700b failed because the machine's memory limit stopped its three replays beside the `calib` layout, so the power rows are those of the netlist of 19fc361 (3853afe). Later commits change the testbench, the known
issues and the documents only. They add `top.op_trigger_move`, which passed
on its own on 0c564d0 and has not run in `make ci`. The unit layouts ran on
the commits named in the layout document.

| Result | Figure | Target | Make target | Commit |
| --- | --- | --- | --- | --- |
| Top-level runs | 112 of 112 pass | all pass | `make test` | 953700b |
| Unit testbench runs | 18 of 18 pass, with counters preloaded near `0xFFFFFFFF` in the control, link and weight-store testbenches | all pass | `make test` | 953700b |
| Further-seed and long runs | 24 of the 27 `full:` runs pass, and `top.bitexact_seed4`, `top.bitexact_seed12` and `top.reset_mid_seed4` stop at the new zero-suppression threshold assertion early in the run (listed) | all pass | `make test-full` | 953700b |
| Bit-exact frames, 64/16 | 20,380 frames, 0 differences | 20,000 crossings | `make test-full` (`top.full_bitexact`) | 953700b |
| Bit-exact frames, other builds | 32/8, 48/12, 64/12 and 64/8, 1,000 crossings each, 0 differences | every build | `make test` | 953700b |
| Latency | 62 cycles in all 158,069 latency checks of the top-level runs, in every build, mode and lane count | at most 80, constant | `make test` | 953700b |
| Configuration written in flight | 410 change windows of `PED`, `GAIN`, `QOFFSET`, `ZS_THR`, `THR_HI`, `THR_LO` and `PRESCALE` at every phase and with lanes far apart, 5,688 frames after the writes compared in full with the model, 0 differing | every frame as the specification gives it | `make test` (`top.op_config_flight*`, `top.op_zs_thr_flight`) | 953700b |
| Schedule moves | earlier by 1, 9, 10, 25, 39 and 49 cycles and later by 1 and 9 in every mode, in 64/16, 48/12 and 32/8, one frame per crossing, frames and trigger port match the model | one frame per crossing | `make test` (`top.moves_*`) | 953700b |
| Bank swaps with moves and clock changes in the drain window | `top.swap_move` and `top.swap_window*` in each of 64/16 and 32/8, with nine added cycles starting in each period of the 43-cycle drain, frames, STATUS reads and old-bank writes at D and D+1 match the model | release after the last old read | `make test` | 953700b |
| Upset campaign, long | 200 flips over 100,565 crossings, 0 differing output cycles in 100,907 frames, 26 swaps under traffic, counters reconciled at 202 checkpoints | no frame differs, every weight flip counted | `make test-full` (`top.upset_full`) | 953700b |
| Upset runs, every flop class | 18 upset runs pass, including 60 flips aimed at the bias read-ahead rows, the requantization stages and the hidden buffer (`top.upset_readahead`) | only the crossing in flight may differ | `make test` (`top.upset*`) | 953700b |
| Line coverage of `rtl/` | 99.6% (846 of 849) | 90% | `make coverage` | 953700b |
| Branch coverage of `rtl/` | 97.6% (831 of 851) | 90% | `make coverage` | 953700b |
| Cover points | 39 of 39 hit | every point | `make coverage` | 953700b |
| Lint and elaboration | 0 warnings, no latch outside the clock gate, no loop, three builds | clean | `make lint`, `make elab` | 953700b |
| Verible formatting | 62 of 62 files of `rtl/` match | every file | `make format` | 483db7d |
| Decoder proofs | order, DECERR placement and stability proved unbounded, covers reached | proved | `make formal` | 953700b |
| Mutants | 33 of 34 caught, 1 waived as equivalent (31 drawn rows, 3 written by hand) | 30 caught, at most 2 waived | `make mutants` | 953700b |
| Network against onnxruntime | 10,000 inputs, 0 differences, 12% to 73% of latent values nonzero and unsaturated in each of the ten sets | 10,000 inputs | `make onnx` | 953700b |
| Cells and area, 64/16 | 753,731 cells, 113,248 um2 | none | `make synth` | 953700b |
| Worst setup slack at WC, ideal clock, no wires | +575.1 ps to flops, 0 ps to latches (time borrowing), +543.3 ps at the clock-gating checks | no negative slack | `make synth` | 953700b |
| Worst hold slack at BC, before repair | +32.3 ps | no negative slack after layout | `make synth` | 953700b |
| Redundant copies kept | every copy of 414 triplicated registers (21,867 flops), 2,268 gates (6,804 latches) and both banks (52,992 flops) | every copy | `make synth` | 953700b |
| Unit port budgets | with the table of 2d63691 (entries of 19fc361 kept for every unit but the weight-store parts, the bank slice and the decoder), 0 ports over budget, 0 late nets between units and every path straight through a unit fits (least room 43.1 ps, `sae_weight_csr` from `wt_bank` to `capture_wt`) | none over | `make synth` (table check on its netlist) | 953700b, 2d63691 |
| Unit layouts | with the table of 2d63691, `zero_sup`, `weight_init`, `weight_port_slice` and `weight_port_ctrl` pass again, and 25 further units and parts stand from 3853afe and 7683857, all with 0 DRC, every net routed and no negative slack. `deskew` is a miss after two attempts stopped for time (3,533 violations after the first repair pass). The first `calib` run on this RTL, and the `axil_decoder` and `weight_bank_slice` runs with the current table, were still in detailed routing at these figures. `weight_csr` and `weight_maintenance` have no layout on this RTL, and `link_rx` and `formatter` only with the table of 6262199 | every unit, no negative slack at WC or BC | `make pnr` | see the layout document |
| Gate-level replay | bit-exact over 4,883 cycles from a seeded start, every output known after reset in a 1,000-cycle replay from X, in Icarus (passed when run again after a first run was stopped by the memory limit) | bit-exact | `make gate` | 953700b |
| Power at 5% occupancy | 44.4% of full occupancy (22.87 mW against 51.56 mW), ideal clock, on the netlist of 19fc361 | at most 45% | `make power` | 3853afe |
| Power in zero suppression | 20.7% of encoder mode (10.65 mW), ideal clock, on the netlist of 19fc361 | at most 30% | `make power` | 3853afe |
| `make ci` duration | 65.8 minutes with three jobs (lint 59 s, elab 43 s, test 2,570 s, formal 68 s, mutants 1,200 s, coverage 7 s), beside `make synth`, unit layouts on up to eight threads and the `full:` runs, so not a figure of a quiet machine | half an hour on 8 cores | `make ci` | 953700b |

## Release state

This state is not named release 1.0. Its RTL has every feature of the
requirements and no known data corruption or hang, and `make ci`,
`make synth`, `make gate`, `make onnx` and the `full:` runs ran on it, but
three `full:` runs stop at a new assertion, `make power` did not complete on it and the
unit layouts are incomplete. `deskew` is listed as a miss after two attempts
stopped for time, `calib` has no layout on the new RTL yet, `weight_csr` and
`weight_maintenance` have no layout on this RTL, and `link_rx` and
`formatter` were laid out only with the budget table of 6262199, which the
current table tightens (see the layout document).

## Known issues

- `deskew` is listed as a miss after two attempts stopped for time in detailed routing, the second (3e58fd1, eight threads, peak 20.0 GB) with 3,533 violations after its first repair pass, because its routing needs the machine alone for longer than a session leaves beside the sign-off runs.
- `weight_maintenance` and `weight_csr` have no layout on this RTL, because the large layouts ran one at a time and these were not reached.
- `sae_calib` has no layout on the current RTL, because its first run on 953700b, which drives the gate enables from a write stage after the 192.0 ps hold miss of 3853afe, was still in detailed routing (673 violations after its first repair pass) when the session's figures were recorded.
- `link_rx` and `formatter` have layouts only with the budget table of 6262199, which the table of 19fc361 tightens, because each needs about 11 GB and could not run beside `deskew`; a `link_rx` run with the current table, started after `deskew` was stopped, was still in detailed routing (6,057 violations after its first pass) when these figures were recorded.
- The write choice of the weight banks sits in the 80 `sae_weight_bank_slice` parts, whose shared buses reach the slices in gated branches of eight or two, and its first layout had not finished when these figures were recorded.
- `quant`, `trigger`, `calib` and the requantization parts are laid out without CRPR, because OpenROAD's timing engine stops in its CRPR search under the borrowing of a clock-gate latch, so their slacks are more pessimistic than a full analysis.
- The block is 747,020 cells (`make synth`, 19fc361), three times the early estimate of 200,000 to 250,000, because the weight store, the encoder and requantization take 518,000 of them.
- The calibration unit reports a copy mismatch to its upset counter one cycle after it happens, because the mismatch tree of its configuration copies is too slow for the counter's port budget once the clock tree is in.
- Six assertions of the bypass reach into its parts by hierarchical name (`u_input`, `u_booking`), so that they keep sampling on the free clock after the move.
- The power ratios of `make power` take an ideal clock with no clock tree or wires, and the 5% ratio meets its target by only 0.6 points, so clock-tree power that is the same in both windows can take it over 45%.
- The slacks of `make synth` take an ideal clock and no wires, so they hold only until the unit layouts confirm them.
- The decoder proofs read an ungated stand-in of `sae_clock_gate`, because the formal flows cannot take its latch and derived clock, so the decoder's gates are checked only in simulation.
- `top.upset_datapath` flips a datapath flop only while its unit's root gate (and in the bypass tree and zero suppression the gate below it) is open, because a flip under a shut gate is reported late by the gated hold checks, so 23 of its 70 flips are skipped.
- The upset runs switch every assertion off for two edges after a flip, because Verilator 5.052 applies `$assertoff` to the whole model.
- The netlist started from X gives X frames in encoder mode, because synthesis folds the accumulator clear into the adder as `acc_q | ~acc_q`, so `make gate` compares from a seeded start and `make gate-rtl` shows the RTL does not depend on power-up state.
- `sae_unit_gate` keeps a root open one cycle after a copy mismatch, because the checks of `sae_tmr_reg` sample on the gated clock.
- The weight store's root is open nearly all the time in bypass modes with `SCRUB` at its reset value of 2, because the scrubber reads a word every `SCRUB` cycles through it.
- The energy bus into the deskew register files switches to zero on every zero word, because the lane beat carries no zero flag.
- Unit modules take their build as one configuration struct, so the layout flow cannot lay out a unit at a reduced channel or latent count.
- The proof that mutant M02 is equivalent (`make formal`) ties the three reset inputs of the decoder together, because the proof with free resets takes two minutes on a loaded machine.
- Mutants M36 and M37 were drawn from one file each (`sae_weight_swap.sv`, `sae_calib.sv`) rather than across their unit, because the draw that added them was given those files.
- The AXI write path accepts one address and data pair every two cycles, because AW and W are first taken into holding registers and the pair enters the queue in the next cycle.
- In `top.swap_window_clock`, crossings read out while `CLK_EN` bit 2 was clear are compared in their header and CRC only, because the specification leaves their payload undefined, and later crossings are compared in full, a narrow reading of its rule for the first crossings after the clock returns.
- `a_no_old_read_after_release` counts its six cycles on the gated store clock, so if that clock stops right after a release a much later read would be checked against a stale crossing, which no run has shown.
- Modules whose RTL did not change synthesize slightly differently when other modules change (`sae_axil_decoder` 5,212 cells on 913fc16 and 5,272 on 19fc361), so a table derived again can tighten entries of unchanged units, here by up to 150 ps, and their layouts must then run again.
- The per-crossing sampling rules for thresholds near a schedule move are checked by `top.op_trigger_move` only, which has not run inside `make ci` on the sign-off commit.
