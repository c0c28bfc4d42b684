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

The current RTL is that of 19fc361, where the weight store takes the
array's quiet flag last in its maintenance reads and scrubs, which changes
timing but not behaviour. 3853afe adds the budget table derived from the
netlist of 19fc361, and 827df7e changes only the testbench, which keeps
assertions off until the first release of reset. 5ee9576 adds the `op_`
and `sc_` runs to the testbench and gives DECERR in the model for a bank
address with bit 1 or 0 set, as the register map says. `make ci` (lint, elab, test, formal,
mutants, coverage) ran on 5ee9576, where the mutant stage was run again
after the disk filled in its first run, `make synth` and
`make format` on 19fc361, `make gate` and `make onnx` on 3853afe, and
`make test-full` on 19fc361, where its one failing run was fixed in the
testbench of 827df7e, after which its 27 `full:` runs passed again.
`make power` ran on 3853afe with the netlist of 19fc361. The unit layouts
ran on the commits named in their row.

| Result | Figure | Target | Make target | Commit |
| --- | --- | --- | --- | --- |
| Top-level runs | 111 of 112 pass, and `top.op_zs_thr_flight` fails as listed | all pass | `make test` | 5ee9576 |
| Unit testbench runs | 18 of 18 pass | all pass | `make test` | 5ee9576 |
| Longer and further-seed runs | 134 of 134 pass on 827df7e (`make test` in `make ci` and the 27 `full:` runs, run apart without coverage); `make test-full` on 19fc361 gave 133 of 134, where `top.bitexact_seed9` stopped at the first clock edge on a register-file address check of random start state, which the testbench of 827df7e leaves to reset | all pass | `make test-full` | 827df7e, 19fc361 |
| Bit-exact frames, 64/16 | 20,380 frames, 0 differences | 20,000 crossings | `make test-full` (`top.full_bitexact`) | 827df7e |
| Bit-exact frames, other builds | 32/8, 48/12, 64/12 and 64/8, 1,000 crossings each, 0 differences | every build | `make test` | 827df7e |
| Latency | 62 cycles in all 127,752 latency checks of the top-level runs, in every build, mode and lane count | at most 80, constant | `make test` | 19fc361 |
| Schedule moves | earlier by 1, 9, 10, 25, 39 and 49 cycles and later by 1 and 9 in every mode, in 64/16, 48/12 and 32/8, one frame per crossing, frames and trigger port match the model | one frame per crossing | `make test` (`top.moves_*`) | 827df7e |
| Bank swaps with moves and clock changes in the drain window | `top.swap_move` and `top.swap_window*` in each of 64/16 and 32/8, with nine added cycles starting in each period of the 43-cycle drain, frames, STATUS reads and old-bank writes at D and D+1 match the model | release after the last old read | `make test` | 827df7e |
| Upset campaign, long | 200 flips over 100,565 crossings, 0 differing output cycles in 100,907 frames, 26 swaps under traffic, counters reconciled at 202 checkpoints | no frame differs, every weight flip counted | `make test-full` (`top.upset_full`) | 827df7e |
| Upset runs, every flop class | 18 upset runs pass, including 60 flips aimed at the bias read-ahead rows, the requantization stages and the hidden buffer (`top.upset_readahead`) | only the crossing in flight may differ | `make test` (`top.upset*`) | 827df7e |
| Line coverage of `rtl/` | 99.6% (832 of 835) | 90% | `make coverage` | 5ee9576 |
| Branch coverage of `rtl/` | 97.5% (810 of 831) | 90% | `make coverage` | 5ee9576 |
| Cover points | 39 of 39 hit | every point | `make coverage` | 5ee9576 |
| Lint and elaboration | 0 warnings, no latch outside the clock gate, no loop, three builds | clean | `make lint`, `make elab` | 5ee9576 |
| Verible formatting | 61 of 61 files of `rtl/` match | every file | `make format` | 19fc361 |
| Decoder proofs | order, DECERR placement and stability proved unbounded, covers reached | proved | `make formal` | 5ee9576 |
| Mutants | 33 of 34 caught, 1 waived as equivalent (31 drawn rows, 3 written by hand) | 30 caught, at most 2 waived | `make mutants` | 5ee9576 |
| Network against onnxruntime | 10,000 inputs, 0 differences, 12% to 73% of latent values nonzero and unsaturated in each of the ten sets | 10,000 inputs | `make onnx` | 3853afe |
| Cells and area, 64/16 | 747,020 cells, 112,356 um2 | none | `make synth` | 19fc361 |
| Worst setup slack at WC, ideal clock, no wires | +702.6 ps to flops, 0 ps to latches (time borrowing), +721.0 ps at the clock-gating checks | no negative slack | `make synth` | 19fc361 |
| Worst hold slack at BC, before repair | +32.3 ps | no negative slack after layout | `make synth` | 19fc361 |
| Redundant copies kept | every copy of 413 triplicated registers (21,783 flops), 2,267 gates (6,801 latches) and both banks (52,992 flops) | every copy | `make synth` | 19fc361 |
| Unit port budgets | with the table derived from this netlist (395 entries on 19,036 bits, none short of its 100 ps margin), 0 ports over budget, 0 late nets between units and every path straight through a unit fits (least room 53.2 ps, `sae_weight_maintenance` from `read_valid` to `bank_rd_slice`) | none over | `make synth` (table check on its netlist) | 19fc361 |
| Unit layouts | 29 units and parts pass with the table derived from 19fc361, with 0 DRC, every net routed and no negative slack, among them all twelve new parts (the closest, `regfile`, keeps +12.8 ps at WC at flops behind its borrowing latches). `calib` misses hold by 192.0 ps at WC and 97.0 ps at BC in its second attempt, on paths from the slow-control write request to clock-gate enable latches, and is listed as a miss. `link_align` stands from 0f5298b. `link_rx` and `formatter` have layouts only with the table of 6262199. The first `deskew` attempt on this RTL was stopped for time in detailed routing at 10,449 violations, and `weight_csr` and `weight_maintenance` have no layout on this RTL | every unit, no negative slack at WC or BC | `make pnr` | 3853afe, 7683857 (`encoder_period`, `bypass_booking`), 0f5298b (`link_align`) |
| Gate-level replay | bit-exact over 4,883 cycles from a seeded start, every output known after reset in a 1,000-cycle replay from X, in Icarus | bit-exact | `make gate` | 3853afe |
| Power at 5% occupancy | 44.4% of full occupancy (22.87 mW against 51.56 mW), ideal clock | at most 45% | `make power` | 3853afe |
| Power in zero suppression | 20.7% of encoder mode (10.65 mW), ideal clock | at most 30% | `make power` | 3853afe |
| `make ci` duration | 39.4 minutes with three jobs (lint 41 s, elab 35 s, test 1,545 s, formal 41 s, mutants 701 s, coverage 3 s), beside layouts on up to nine threads and test runs, so not a figure of a quiet machine | half an hour on 8 cores | `make ci` | 827df7e |

## Release state

This state is not named release 1.0. Its RTL has every feature of the
requirements and no known data corruption or hang, and every sign-off run
ran on it, but the unit layouts are incomplete. `calib`
misses hold in its second attempt, `deskew`, `weight_csr` and
`weight_maintenance` have no layout on this RTL, `link_rx` and `formatter`
were laid out only with the budget table of 6262199, which the current table
tightens (see the layout document), and the write choice of the weight banks
has no layout. A zero-suppression frame can also mix two thresholds when
`ZS_THR` is written during its crossing (see the known issues).

## Known issues

- `weight_maintenance` and `weight_csr` have no layout on this RTL, and the first `deskew` attempt (3853afe) was stopped for time in detailed routing after 117 minutes on four threads at about 17.5 GB, with its first repair pass at 10,449 violations, because its routing needs the machine alone for more than the part of a session that was left beside the other units.
- `sae_calib` misses hold by 192.0 ps at WC and 97.0 ps at BC in its second attempt (3853afe), on paths from the slow-control write request input to the enable latches of its register gates, whose clock arrives 446 ps after the edge against 66 ps at the port reference flop, because the flow's hold repair left these input-to-latch paths; its first attempt missed WC setup by 54.7 ps on the RTL before the upset report was registered (f693692).
- `link_rx` and `formatter` have layouts only with the budget table of 6262199, which the table of 19fc361 tightens, because each needs about 11 GB and could not run beside `deskew`; a `link_rx` run with the current table, started after `deskew` was stopped, was still in detailed routing (6,057 violations after its first pass) when these figures were recorded.
- The write choice of the weight banks (15,952 cells of `sae_weight_store` in `make synth`) has no layout, because as 80 slice parts its shared nets missed the period by 1,032.9 ps in synthesis, which cannot buffer them across kept modules, and a part per bank would have about 6,300 ports.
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
- Mutant M02 is waived as equivalent by reasoning, because no eqy or mcy proof has been made.
- Mutants M36 and M37 were drawn from one file each (`sae_weight_swap.sv`, `sae_calib.sv`) rather than across their unit, because the draw that added them was given those files.
- The AXI write path accepts one address and data pair every two cycles, because AW and W are first taken into holding registers and the pair enters the queue in the next cycle.
- The testbench's lane senders keep the crossings they have built across a restart, so only the runs that clear them (`top.swap_window*`, `top.swap_move`) may restart the lanes at another first BX.
- In `top.swap_window_clock`, crossings read out while `CLK_EN` bit 2 was clear are compared in their header and CRC only, because the specification leaves their payload undefined, and later crossings are compared in full, a narrow reading of its rule for the first crossings after the clock returns.
- `a_no_old_read_after_release` counts its six cycles on the gated store clock, so if that clock stops right after a release a much later read would be checked against a stale crossing, which no run has shown.
- Modules whose RTL did not change synthesize slightly differently when other modules change (`sae_axil_decoder` 5,212 cells on 913fc16 and 5,272 on 19fc361), so a table derived again can tighten entries of unchanged units, here by up to 150 ps, and their layouts must then run again.
- The top-level testbench keeps every assertion off until reset is first released, because a reset synchronizer that starts low at time zero gives its flops no reset edge in simulation, so the first reset window is not checked by assertions.
- A `ZS_THR` write that takes effect while a crossing's lanes pass the zero-suppression stage applies to its later lanes only, so one frame mixes the old and the new threshold (`top.op_zs_thr_flight`, listed as failing), because each lane is compared in its own cycle against the register's value then.
- The interface specification gives no first crossing for `THR_HI`, `THR_LO`, `QOFFSET`, `PED`, `GAIN` and `ZS_THR`, so the `op_config_flight` runs accept the old or the new value for 130 cycles after a write and do not check the model's sampling points there, where model and design differ in 18 and 6 frames.
- A top-level run does not fail on an AXI request left unanswered at its end, because only the 4,000-cycle watchdog catches one, and counter saturation at `0xFFFFFFFF` is not reached by any run.
- A gated triplicated register whose three copies start equal and whose gate stays shut is never reset in simulation when all three synchronizers start low, which no run has shown.
