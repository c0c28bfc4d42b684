Sigtuna-AE layout
=================

The whole block comes to far more standard cells on ASAP7 than the OpenROAD
flow scripts take in one piece on our machines, where a layout needs about
18 GB for 60,000 cells and about 40,000 cells is the practical limit beside
other work. We therefore lay it out unit by unit. Each unit is one
RTL module, synthesized, placed and routed on its own as the top, from the same
``syn/config.mk`` and ``syn/constraints.sdc`` that ``make synth`` uses. A unit
is elaborated with its default parameters, which give the default 64-channel,
16-value build. Every RTL module elaborates as a top in the flow's slang
frontend, including those whose ports are configuration-dependent structs.

Running the flow
----------------

``make pnr`` lays out every unit that has a settings file in ``syn/pnr/``, one
after the other, and then prints the summary of ``scripts/pnr_report.py``.
A subset is chosen with ``PNR_UNITS``, for example::

   make pnr PNR_UNITS="link_lane trigger"

The flow runs on two threads unless ``PNR_CORES`` says otherwise, and its work
folder is ``build/pnr/<unit>`` unless ``PNR_WORK`` names another one. Each
unit starts from an empty work folder. ``FLOW_HOME`` must point at the
``flow`` folder of OpenROAD-flow-scripts. Units of under about 10,000 cells can run three at
a time in separate work folders, but a unit of 26,000 cells (``link_rx``)
already peaks at 11.0 GB, so the large ones run alone.

A unit settings file includes ``syn/config.mk`` and then sets only the top
module (``DESIGN_NAME``), the short name of the run (``DESIGN_NICKNAME``) and
the floorplan (``CORE_UTILIZATION``, ``PLACE_DENSITY``, and the pin spacing
``PLACE_PINS_ARGS`` where a unit has many ports). A unit whose ports need
more edge than its cells give it (``weight_csr`` with 3,118 ports and
``weight_maint_pick`` with 2,960 and ``deskew_control`` with 1,691) sets ``DIE_AREA`` and ``CORE_AREA``
instead of ``CORE_UTILIZATION``, so that its pins sit three to four tracks
apart. Everything else, from the synthesis
frontend to the corners, comes from the shared configuration.
``PNR_STAGE`` stops the flow after an ORFS target (``PNR_STAGE=cts``, for
example), to try a floorplan. Such a run prints no summary and never counts
as a layout.
OpenROAD at times crashes in its multi-threaded timing search (signal 6 or
11 with ``sta::DispatchQueue`` or ``sta::Latches`` in the stack). The flow is make-based, so the script
then runs the stage that crashed again on one thread and goes on with the
rest on all cores. It keeps each crash log as ``flow-crash-N.log`` and gives a
unit at most three such repeats. Any other failure fails the unit.
``quant`` crashed this way at the end of clock tree synthesis in two runs on
one RTL (signal 6, then 11).

A few units need a setting of the timing engine or the resizer, which their
settings file loads as the platform's Tcl hook. On ``quant``, ``calib``,
``trigger``, ``timing`` and the two requantization parts, OpenROAD's timing
engine stopped in its CRPR or latch search under the borrowing of a
clock-gate latch, so these run without CRPR (``syn/pnr/no_crpr.tcl``), which
only makes their slacks more pessimistic. On ``csr_slave``, whose inputs
reach its flops straight from the ports, hold repair to the 20 ps margin
needs more buffers than the flow's default of a fifth of the instance count,
so ``syn/pnr/hold_buffers.tcl`` allows half.
The script writes the commit of the sources into ``commit.txt`` in the work
folder before it starts, with a ``+`` when ``rtl/``, ``syn/`` or the script
differ from that commit, and the summary shows it next to the figures.

The layout run sets ``SAE_TIME_RESETS=1``, so the recovery and removal checks
inside the unit are timed from the start, and the flow buffers the reset nets
after global placement. A unit takes its resets at its ports like any other
input, at the default input budget of 500 ps. Whether the block's reset trees
deliver them by then is checked by ``make synth`` (see "Reset release" in the
implementation document).

Port delays in layout
---------------------

``syn/constraints.sdc`` gives every input and every output of a laid-out unit a
minimum delay of 0 ps. A unit output promises no contamination delay to the
unit it drives, so each layout repairs the hold of its own inputs from zero.
Only the inputs of ``sae_top`` count on 50 ps, the contamination delay of the
concentrator's flops. The maximum delay is the port's budget, which is 500 ps unless
``syn/budgets.tcl`` lists the port for the unit being laid out (see "Unit
port budgets" in the implementation document). Each listed port that was
applied is named in the synthesis log of the run, for example
``constraints: output data 0 63 budget 1110 ps on 64 ports`` in
``logs/asap7/secded_dec/base/1_synth.log``. ``make synth`` measures the
delays from the ideal clock edge. Once the clock tree is built, though, a flop that captures
straight from an input port sees the whole insertion delay of its tree, while
the neighbour that drives the port in the block sits on the same tree and
launches just as late. Measured from the ideal edge, the minimum delay would
show hold violations that the block does not have.

When ``SAE_TIME_RESETS=1``, the SDC therefore measures every port delay from
the clock pin of one of the unit's own flops on the ungated clock (the first
by name, given in the floorplan log as ``constraints: port delays from ...``).
The budgets keep their values, and the reference follows the insertion delay
of each corner. Before clock tree synthesis the clock is ideal and the
reference pin adds nothing. A unit without an ungated flop is measured from
its first gated flop.

``sae_quant`` shows the effect. Its bypass register ``byp_beat`` loads
``energy_beat.energy`` through one input buffer on the gated ``byp_clk``,
whose tree is about 250 ps deep at WC and 150 ps at BC. In ``make pnr`` on
the ``quant`` RTL of 22c6af7, measured from the ideal edge, 622 endpoints failed hold after clock tree synthesis (worst
-183 ps at WC, -91 ps at BC), and hold repair gave up after 1,071 buffers.
Measured from the reference flop (215 ps at WC, 117 ps at BC), with the
50 ps minimum input delay that units then had, the same path had +32 ps at
WC and +26 ps at BC before any repair, and the flow found no hold violation
to repair.

Setup on port paths loses about the same insertion delay, because the
neighbour launches as late as the reference flop.

Pass criteria
-------------

A unit passes when all of the following hold after the final report:

* every signal net is routed,
* the detailed router reports no DRC violation,
* no setup or hold slack is negative at the slow (WC) or the fast (BC) corner,
* the clock period is 2500 ps (400 MHz).

The final timing uses the parasitics that OpenRCX extracts from the routed
layout. The flow repairs hold before routing, on estimated wires, and we ask
it for 20 ps of margin (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). With the
zero minimum input delay, a repair to 0 ps left ``link_lane``,
``encoder_seq``, ``encoder_column`` and ``deskew_lane`` between 0.1 ps and
4.1 ps short at BC on the routed parasitics.

``scripts/pnr_report.py`` reads the flow's own reports and fails on a missing
report, on a line it cannot parse and on any of the conditions above. It
reads ``6_report.json`` and ``5_2_route.json`` (metrics), ``5_route_drc.rpt``
(router violations, empty when clean), ``synth_stat.txt`` (cell count), the
elapsed time and peak memory line at the end of every stage log, the run's
``commit.txt`` and ``6_corner_slack.rpt``. The last one is written by
``syn/pnr/corner_slack.tcl`` at the end of the final report, because the
flow's metrics give only the worst slack over both corners. It also counts
the signal nets of two or more pins that have no routed wire.

Units
-----

The cut follows the module hierarchy. A unit must stay under about 40,000
cells, so a larger unit is laid out through its parts, the modules it
contains. The calibration unit (39,617 cells in ``make synth`` on f8f9593)
has no module part that carries its bulk, so it is laid out whole as the only
job on the machine. The deskew buffer is laid out through nine parts. Each of
its eight lanes (``sae_deskew_lane``) holds the lane's eight register files,
the BX, partial sum and zero flags of each slot with the triplicated slot
valid bits, the words held around a resync and the read of its slot, with 21 ports of 234 bits and 6,241
cells in its layout. The control part (``sae_deskew_control``) holds the
read schedule, the capture, gap, clear and drop lines, the lane masks and
errors, the closed slots, the crossing start, the lane stream with its beat
control and the eight-to-one lane select of the read data, with 28 ports of
1,691 bits and 4,253 cells in its layout. Where a part is repeated we lay out one copy,
for example one of the 32 encoder columns, one of the eight deskew lanes, one
of the sixteen requantization lanes or one of the three merge nodes of the
bypass. The requantization lane sits below the unit's four stage gates and
takes their clocks as ports whose names end in ``gclk``, and both parts of
the deskew buffer take the deskew unit clock the same way (``unit_gclk``).
The SDC defines the core clock on those ports as well as on ``clk``.

Each part is laid out at its own default parameters, and these are the
parameters of its instances in ``sae_top`` with one exception.
``sae_regfile`` defaults to 16 words of 72 bits, while a weight bank holds
files of 10 words (weight slices) and 6 words (bias slices) of 72 bits. The
``regfile`` layout is therefore larger than any file of a bank, and its read
multiplexer has one more level. The deskew lanes use the same module at
8 words of 16 bits, which are laid out with the lane, and the formatter's
buffers are laid out with the formatter.

``sae_secded_dec`` is purely combinational. Its layout has no clock tree,
and the SDC clock becomes a virtual clock, so only the paths from the
codeword inputs to the outputs are timed. With the budget table the inputs
keep 500 ps and the outputs are listed with 1,040 ps (``err_double``) to
1,080 ps (``data``), so the decoder gets 920 ps to 960 ps of the period, and
its layout on 0f5298b keeps +181.4 ps at WC (table below).

.. list-table::
   :header-rows: 1

   * - Settings
     - Top
     - Part of
   * - ``calib``
     - ``sae_calib``
     - whole unit, laid out alone
   * - ``deskew_lane``
     - ``sae_deskew_lane``
     - deskew buffer, one of eight lanes
   * - ``deskew_control``
     - ``sae_deskew_control``
     - deskew buffer, its read schedule, crossing start and lane stream
   * - ``csr_slave``
     - ``sae_csr_slave``
     - calibration, its slow-control port
   * - ``link_rx``
     - ``sae_link_rx``
     - whole unit
   * - ``link_lane``
     - ``sae_link_lane``
     - link receiver, one of eight lanes
   * - ``link_align``
     - ``sae_link_align``
     - link receiver
   * - ``quant``
     - ``sae_quant``
     - whole unit
   * - ``timing``
     - ``sae_timing``
     - whole unit
   * - ``clock_ctrl``
     - ``sae_clock_ctrl``
     - whole unit
   * - ``axil_decoder``
     - ``sae_axil_decoder``
     - whole unit, with its two queues
   * - ``trigger``
     - ``sae_trigger``
     - whole unit
   * - ``formatter``
     - ``sae_formatter``
     - whole unit
   * - ``encoder_seq``
     - ``sae_encoder_seq``
     - encoder
   * - ``encoder_period``
     - ``sae_encoder_period``
     - encoder
   * - ``encoder_hidden``
     - ``sae_encoder_hidden``
     - encoder
   * - ``encoder_out``
     - ``sae_encoder_out``
     - encoder
   * - ``encoder_operands``
     - ``sae_encoder_operands``
     - encoder array, operand registers and zero flags
   * - ``encoder_column``
     - ``sae_encoder_column``
     - encoder array, one of 32 columns
   * - ``requant_lane``
     - ``sae_requant_lane``
     - requantization, one of sixteen lanes
   * - ``requant_readahead``
     - ``sae_requant_readahead``
     - requantization, bias read-ahead
   * - ``weight_counters``
     - ``sae_weight_counters``
     - weight store
   * - ``weight_swap``
     - ``sae_weight_swap``
     - weight store
   * - ``weight_scrubber``
     - ``sae_weight_scrubber``
     - weight store
   * - ``weight_scrub_pacing``
     - ``sae_weight_scrub_pacing``
     - weight store
   * - ``weight_init``
     - ``sae_weight_init``
     - weight store
   * - ``weight_csr``
     - ``sae_weight_csr``
     - weight store
   * - ``weight_maintenance``
     - ``sae_weight_maintenance``
     - weight store
   * - ``weight_port_ctrl``
     - ``sae_weight_port_ctrl``
     - weight array port, requests, tags and counts
   * - ``weight_port_slice``
     - ``sae_weight_port_slice``
     - weight array port, one of 40 slices
   * - ``secded_dec``
     - ``sae_secded_dec``
     - weight array port slice, its decoder
   * - ``weight_bank_slice``
     - ``sae_weight_bank_slice``
     - weight bank, one of 64 weight slices with its read and write choice
   * - ``weight_bank_decode``
     - ``sae_weight_bank_decode``
     - weight bank, one of two, its write decode and the branches of its
       shared write buses
   * - ``weight_maint_pick``
     - ``sae_weight_maint_pick``
     - weight bank, one of two, the maintenance read word pick
   * - ``regfile``
     - ``sae_regfile``
     - weight bank slice, at 16 words instead of 10 or 6
   * - ``zero_sup``
     - ``sae_zero_sup``
     - bypass
   * - ``sort8``
     - ``sae_sort8``
     - bypass
   * - ``top_merge``
     - ``sae_top_merge``
     - bypass, one of three merge nodes
   * - ``bypass_input``
     - ``sae_bypass_input``
     - bypass, input registers
   * - ``bypass_booking``
     - ``sae_bypass_booking``
     - bypass, result booking and payload

Results
-------

The first table gives the ``make pnr`` runs with the current SDC, whose
minimum input delay of a laid-out unit is 0 ps, and the current budget
table. The module files of every unit are the same on 808f204, aa797b9,
8f43009, 9b2776b, d423c6e and 61984ef, except those of the two deskew parts,
which are laid out on 61984ef, where the lane's held words take a reset. The
budget table is that of d00f499 up to 8f43009. From bc8e983 on, the entries
of the two deskew parts are derived again from the netlist of 8f43009, and
every other entry is unchanged, so each unit ran with the entries that
``make synth`` on 61984ef checks. The runs on 808f204 repaired hold to 0 ps,
and the later ones to 20 ps. From d423c6e on, ``timing`` runs without CRPR
and ``csr_slave`` may add hold buffers up to half its instance count (see
`Running the flow`_). The first runs of ``link_lane``, ``encoder_seq``,
``encoder_column`` and ``deskew_lane`` on 808f204 missed BC hold by 0.1 ps to
4.1 ps, and are not in the table.

Slack is in picoseconds, area in square micrometres, peak memory in GB and
the run time in minutes. The units ran on two threads, ``calib`` and
``formatter`` on four and ``link_rx`` on six, up to four at a time and beside ``make synth``,
``make ci``, ``make gate`` and ``make power``, so their run times are those
of a loaded machine. Cells are the synthesized count, and utilization is the
cell area over the core area after placement and timing repair. Every signal
net of every unit in the table is routed.

.. list-table:: ``make pnr`` with the current SDC and budget table
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Util.
     - WC setup
     - BC setup
     - WC hold
     - BC hold
     - DRC
     - Peak memory
     - Minutes
     - Result
     - Commit
   * - ``weight_init``
     - 67
     - 15
     - 63.2 %
     - +213.4
     - +392.9
     - +52.6
     - +24.7
     - 0
     - 0.9
     - 2
     - pass
     - ``8f43009``
   * - ``encoder_period``
     - 166
     - 34
     - 58.5 %
     - +130.1
     - +216.4
     - +41.3
     - +20.3
     - 0
     - 1.0
     - 2
     - pass
     - ``8f43009``
   * - ``weight_scrubber``
     - 167
     - 33
     - 56.7 %
     - 0.0 (1)
     - 0.0
     - +35.9
     - +18.1
     - 0
     - 1.0
     - 2
     - pass
     - ``8f43009``
   * - ``weight_swap``
     - 353
     - 59
     - 54.6 %
     - 0.0 (1)
     - 0.0
     - +28.0
     - +17.6
     - 0
     - 1.1
     - 3
     - pass
     - ``8f43009``
   * - ``weight_scrub_pacing``
     - 374
     - 61
     - 53.8 %
     - 0.0 (1)
     - 0.0
     - +41.1
     - +19.1
     - 0
     - 1.1
     - 2
     - pass
     - ``8f43009``
   * - ``bypass_input``
     - 459
     - 108
     - 63.2 %
     - +282.8
     - +357.5
     - +36.1
     - +18.1
     - 0
     - 1.2
     - 3
     - pass
     - ``8f43009``
   * - ``csr_slave``
     - 485
     - 106
     - 60.5 %
     - 0.0 (1)
     - 0.0
     - +43.1
     - +19.3
     - 0
     - 1.1
     - 4
     - pass
     - ``d423c6e``
   * - ``secded_dec``
     - 523
     - 76
     - 53.4 %
     - +89.3
     - +507.4
     - +88.4
     - +43.4
     - 0
     - 1.0
     - 2
     - pass
     - ``8f43009``
   * - ``weight_bank_decode``
     - 684
     - 116
     - 10.8 %
     - +120.1
     - +248.0
     - +83.1
     - +40.8
     - 0
     - 1.1
     - 2
     - pass
     - ``8f43009``
   * - ``encoder_operands``
     - 1,149
     - 228
     - 55.5 %
     - +213.9
     - +270.7
     - +13.5
     - +4.3
     - 0
     - 1.3
     - 6
     - pass
     - ``808f204``
   * - ``weight_port_slice``
     - 1,271
     - 207
     - 53.9 %
     - 0.0 (1)
     - +184.5
     - +18.5
     - +4.7
     - 0
     - 1.3
     - 7
     - pass
     - ``808f204``
   * - ``encoder_seq``
     - 1,637
     - 332
     - 58.4 %
     - 0.0 (1)
     - 0.0
     - +37.4
     - +7.2
     - 0
     - 1.6
     - 7
     - pass
     - ``8f43009``
   * - ``weight_counters``
     - 1,761
     - 337
     - 52.2 %
     - 0.0 (1)
     - 0.0
     - +22.6
     - +7.0
     - 0
     - 1.6
     - 8
     - pass
     - ``808f204``
   * - ``link_lane``
     - 1,791
     - 314
     - 52.7 %
     - +454.4
     - +635.7
     - +44.0
     - +15.3
     - 0
     - 1.4
     - 10
     - pass
     - ``aa797b9``
   * - ``encoder_hidden``
     - 1,820
     - 330
     - 52.2 %
     - +226.5
     - +270.6
     - +29.6
     - +15.2
     - 0
     - 1.6
     - 8
     - pass
     - ``808f204``
   * - ``weight_bank_slice``
     - 2,328
     - 493
     - 49.1 %
     - 0.0 (1)
     - 0.0
     - +42.3
     - +18.9
     - 0
     - 2.7
     - 21
     - pass
     - ``8f43009``
   * - ``regfile``
     - 3,186
     - 705
     - 49.0 %
     - 0.0 (1)
     - 0.0
     - +23.0
     - +8.3
     - 0
     - 2.1
     - 37
     - pass
     - ``9b2776b``
   * - ``requant_lane``
     - 3,937
     - 487
     - 46.1 %
     - 0.0 (1)
     - 0.0
     - +16.9
     - +5.2
     - 0
     - 1.8
     - 10
     - pass
     - ``808f204``
   * - ``timing``
     - 4,086
     - 687
     - 50.1 %
     - 0.0 (1)
     - 0.0
     - +37.4
     - +18.8
     - 0
     - 2.0
     - 19
     - pass
     - ``d423c6e``
   * - ``bypass_booking``
     - 4,210
     - 793
     - 23.7 %
     - 0.0 (1)
     - 0.0
     - +66.4
     - +34.2
     - 0
     - 2.9
     - 12
     - pass
     - ``d423c6e``
   * - ``link_align``
     - 4,216
     - 677
     - 50.0 %
     - 0.0 (1)
     - +75.2
     - +44.7
     - +25.2
     - 0
     - 2.1
     - 12
     - pass
     - ``8f43009``
   * - ``deskew_control``
     - 4,253
     - 729
     - 31.9 %
     - +49.6
     - +124.8
     - +51.5
     - +23.7
     - 0
     - 2.5
     - 19
     - pass
     - ``61984ef``
   * - ``quant``
     - 4,398
     - 779
     - 52.7 %
     - +129.2
     - +191.7
     - +17.8
     - +5.9
     - 0
     - 3.4
     - 30
     - pass
     - ``808f204``
   * - ``weight_port_ctrl``
     - 4,945
     - 880
     - 51.5 %
     - 0.0 (1)
     - 0.0
     - +1.5
     - +3.3
     - 0
     - 2.4
     - 14
     - pass
     - ``808f204``
   * - ``zero_sup``
     - 5,240
     - 803
     - 48.9 %
     - +812.7
     - +1198.0
     - +42.1
     - +19.2
     - 0
     - 2.3
     - 15
     - pass
     - ``d423c6e``
   * - ``axil_decoder``
     - 5,377
     - 1,086
     - 53.8 %
     - 0.0 (1)
     - 0.0
     - +47.3
     - +18.6
     - 0
     - 2.6
     - 18
     - pass
     - ``d423c6e``
   * - ``encoder_column``
     - 5,815
     - 660
     - 45.9 %
     - +88.7
     - +138.8
     - +51.9
     - +21.2
     - 0
     - 2.1
     - 11
     - pass
     - ``8f43009``
   * - ``encoder_out``
     - 5,896
     - 957
     - 51.7 %
     - +200.5
     - +268.8
     - +53.7
     - +24.3
     - 0
     - 2.5
     - 14
     - pass
     - ``d423c6e``
   * - ``deskew_lane``
     - 6,119
     - 1,237
     - 50.5 %
     - 0.0 (1)
     - 0.0
     - +31.9
     - +18.2
     - 0
     - 3.4
     - 59
     - pass
     - ``61984ef``
   * - ``weight_maint_pick``
     - 6,131
     - 780
     - 4.0 %
     - +117.8
     - +465.7
     - +170.1
     - +79.8
     - 0
     - 4.8
     - 14
     - pass
     - ``8f43009``
   * - ``weight_maintenance``
     - 6,269
     - 998
     - 51.2 %
     - 0.0 (1)
     - 0.0
     - +38.8
     - +21.5
     - 0
     - 2.6
     - 22
     - pass
     - ``d423c6e``
   * - ``sort8``
     - 6,917
     - 1,098
     - 49.6 %
     - +83.4
     - +186.8
     - +61.9
     - +25.4
     - 0
     - 2.8
     - 30
     - pass
     - ``d423c6e``
   * - ``clock_ctrl``
     - 7,133
     - 1,349
     - 51.2 %
     - 0.0 (1)
     - 0.0
     - +44.5
     - +26.1
     - 0
     - 3.2
     - 27
     - pass
     - ``d423c6e``
   * - ``trigger``
     - 10,300
     - 1,552
     - 49.0 %
     - 0.0 (1)
     - 0.0
     - +51.4
     - +25.8
     - 0
     - 3.9
     - 29
     - pass
     - ``d423c6e``
   * - ``requant_readahead``
     - 10,624
     - 1,736
     - 50.4 %
     - +88.6
     - +213.9
     - +3.8
     - +0.5
     - 0
     - 4.0
     - 31
     - pass
     - ``808f204``
   * - ``top_merge``
     - 13,628
     - 1,975
     - 47.4 %
     - +48.3
     - +139.9
     - +61.3
     - +25.0
     - 0
     - 4.6
     - 41
     - pass
     - ``d423c6e``
   * - ``link_rx``
     - 26,704
     - 5,040
     - 51.5 %
     - 0.0 (1)
     - 0.0
     - +27.7
     - +20.5
     - 0
     - 11.0
     - 32
     - pass
     - ``d423c6e``
   * - ``formatter``
     - 28,496
     - 6,100
     - 51.7 %
     - 0.0 (1)
     - 0.0
     - +60.5
     - +27.7
     - 0
     - 12.1
     - 85
     - pass
     - ``d423c6e``
   * - ``calib``
     - 39,957
     - 7,261
     - 54.5 %
     - 0.0 (1)
     - 0.0
     - +15.0
     - +5.7
     - 0
     - 14.2
     - 90
     - pass
     - ``808f204``

(1) The worst setup path ends at the enable latch of a clock gate, which
borrows time from the gating check behind it and so reports 0.0 ps. The
corner report gives only the worst path, so we read the other checks out of
the final database of each of these runs with ``scripts/borrow_slack.tcl``,
with propagated clocks and the extracted parasitics, in a step outside
``make pnr`` (the script gives the command). The flops include their
recovery checks. Every one keeps positive slack:

.. list-table:: Worst setup slack behind the borrowing latches, WC / BC (ps)
   :header-rows: 1

   * - Unit
     - To flops
     - Gating checks
     - To outputs
   * - ``weight_scrubber``
     - +524.8 / +641.7
     - +473.2 / +615.8
     - +57.2 / +123.1
   * - ``weight_swap``
     - +425.5 / +685.7
     - +285.7 / +626.7
     - +9.8 / +149.9
   * - ``weight_scrub_pacing``
     - +622.8 / +685.6
     - +794.7 / +1128.9
     - +403.7 / +527.5
   * - ``csr_slave``
     - +637.3 / +706.7
     - +938.1 / +1125.6
     - +257.0 / +313.5
   * - ``weight_port_slice``
     - +764.5 / +1287.5
     - +845.6 / +1121.6
     - +207.4 / +637.6
   * - ``encoder_seq``
     - +859.4 / +949.7
     - +854.5 / +1119.3
     - +312.3 / +435.1
   * - ``weight_counters``
     - +319.8 / +613.3
     - +376.5 / +591.6
     - +608.9 / +954.6
   * - ``weight_bank_slice``
     - +26.0 / +375.9
     - +226.7 / +443.6
     - +338.1 / +419.9
   * - ``regfile``
     - +54.6 / +422.0
     - +433.0 / +632.5
     - +339.4 / +421.3
   * - ``requant_lane``
     - +152.9 / +767.1
     - +236.2 / +787.2
     - +871.0 / +903.7
   * - ``timing``
     - +133.0 / +1025.0
     - +94.8 / +1033.1
     - +296.2 / +352.9
   * - ``bypass_booking``
     - +114.7 / +583.3
     - +158.7 / +623.9
     - +779.9 / +924.1
   * - ``link_align``
     - +529.8 / +1049.0
     - +854.3 / +1128.0
     - +356.9 / +482.3
   * - ``weight_port_ctrl``
     - +18.7 / +393.5
     - +3.4 / +396.9
     - +72.7 / +169.8
   * - ``axil_decoder``
     - +163.4 / +419.4
     - +102.4 / +386.6
     - +301.9 / +550.6
   * - ``deskew_lane``
     - +417.5 / +831.4
     - +456.6 / +776.2
     - +352.4 / +659.1
   * - ``weight_maintenance``
     - +385.9 / +644.0
     - +418.7 / +770.0
     - +3.8 / +114.6
   * - ``clock_ctrl``
     - +433.0 / +754.8
     - +244.9 / +654.7
     - +273.5 / +331.7
   * - ``trigger``
     - +559.5 / +972.5
     - +634.5 / +983.2
     - +308.0 / +368.9
   * - ``link_rx``
     - +336.1 / +827.3
     - +571.9 / +952.7
     - +240.7 / +311.3
   * - ``formatter``
     - +36.2 / +868.4
     - +309.3 / +1021.2
     - +714.2 / +1128.5
   * - ``calib``
     - +94.7 / +791.5
     - +258.1 / +1049.2
     - +74.6 / +197.7

Layout miss
-----------

Two earlier runs of ``formatter`` on the current constraints, on 8f43009 and
9b2776b, and the first runs of ``trigger`` and ``top_merge`` on d423c6e were
stopped in routing from outside the flow when the machine ran short of
memory, and are not in the tables above. ``link_rx`` (11.0 GB) and
``formatter`` (12.1 GB) must run one after the other on our machines.

The unit below is a miss after two attempts on its current RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - State
   * - ``weight_csr``
     - 25,898 and 3,118 ports
     - a miss after two attempts on the RTL that registers the captured
       read word. The second, on bb33feb with the table of 2524ca8, routed
       every net with no DRC violation (17.7 % utilization, hold +52.4 ps at
       WC and +45.6 ps at BC, 12.8 GB, 55 minutes) and missed WC setup by
       39.4 ps on a path straight through the part, from ``array_quiet`` (due
       at 980 ps) to ``maint_read_valid`` (required 1,330 ps before the
       edge). The first, on a0c0670, missed by 44.9 ps from
       ``maint_read_grant`` through the entry update to a read-queue gate
       enable, which the second RTL takes off the gate

Cell counts are the synthesized counts of the layout runs.

Units laid out by their parts
-----------------------------

The large units are laid out through their parts. What stays in the unit's
own module is only timed by ``make synth``. The table gives these modules
with the cells that ``make synth`` on fecfef0 keeps in them outside their
laid-out parts (a module that synthesis does not keep, such as
``sae_encoder_array`` or ``sae_weight_bank``, is counted in its unit).

.. list-table::
   :header-rows: 1

   * - Module
     - Own cells
     - What stays
   * - ``sae_top``
     - 11, and 6 in the reset synchronizers
     - wiring and the three reset synchronizers
   * - ``sae_deskew``
     - 17 on bb33feb
     - the unit clock gate, the upset OR and wiring
   * - ``sae_encoder`` with ``sae_encoder_array``
     - 279
     - the unit gate, the array's tag registers, tree gate and weight flags
   * - ``sae_requant``
     - 534
     - the tag pipeline, the beat weight flags and the gates
   * - ``sae_bypass``
     - 31
     - the unit gate and two second-level gates
   * - ``sae_weight_store`` with ``sae_weight_bank`` and
       ``sae_weight_array_port``
     - 577
     - the root and bank clock gates, each bank's read decode and read word
       pairs, the bank write enables and wiring

Each bank slice is a part of its own (``sae_weight_bank_slice``) that holds
its register file with the read address and write source choice. We lay out
the ten-word weight slice, and the six-word bias slice is the same logic on
a smaller file. Synthesis does not buffer a net that runs from one driver
straight into kept modules, and a first cut with 80 kept slices missed the
period by 1,032.9 ps in ``make synth`` on the init enable. Each bank
therefore feeds every shared bus (the init, write-back and maintenance words
and the maintenance write data) to the slices in branches of eight, each
through a gate of its own that clears the bus while no slice of the branch
can take it. The two read words go out in pairs, because their gates wait
for the array read enables, which arrive late. These gates do not change
what a file sees, and synthesis neither merges nor removes them. The init
engine's enable reaches the slices only through their own decoded enables.
The write decode and the write branches are the bank's second part
(``sae_weight_bank_decode``). The read decode and the read pairs stay in the
bank. The array read enables reach them late, through the capture logic of
the weight CSR and the port control, and a first cut that put them in the
part as well left that chain of four laid-out modules too little room to
share in the port budgets. With the weight CSR, the port control, the
slices and the maintenance pipeline derived again as well, 90 bits stayed
short of 100 ps. The third part of each bank picks the maintenance
pipeline's read word from the words of its 40 slices
(``sae_weight_maint_pick``), so the pipeline takes one codeword per bank
(see "Unit port budgets" in the implementation document).

A unit takes its build configuration as one struct parameter, and the flow
passes only plain top-level parameters, so a unit cannot be laid out at a
reduced build (for example 32 channels) as it stands. That needs a top that
takes the channel and latent counts as plain parameters, as ``sae_top`` does.

Limits of a unit-by-unit layout
-------------------------------

Each unit is timed against the port budgets of ``syn/constraints.sdc`` and
``syn/budgets.tcl``, not against its real neighbours. The unit layouts only
stand for the block where the logic around every unit keeps to these
budgets. ``make synth`` checks this at every port of every laid-out unit and
part, and fails where the far side of a port takes more than the budget or
the near side more than the rest of the period (see "Unit port budgets" in
the implementation document). The table is derived from one netlist, so it
must be generated again when the logic around a unit changes.

A path that runs combinationally through a unit, from an input to an output
as in the SECDED decoder, is held in layout to the period less both budgets,
and ``make synth`` checks that this leaves room for its delay inside the
unit. A path that runs combinationally through several units, for example
from the encoder output stage through requantization and the weight store's
capture logic to the read registers of the weight banks, is split among them
by the budgets of its ports, since each net between two units and each path
through a unit is checked. Glue logic outside the laid-out modules is only
timed in ``make synth``, and the wires between units are not timed until the
block is laid out whole. A layout of a part also
leaves out the wiring of its unit, such as the operand fan-out to the 32
encoder columns or the lists passed between the merge nodes of the bypass.

The port delays of a layout run assume that the neighbour's flops see the
same insertion delay as the reference flop. The real skew between two units
is only known once the block is laid out whole. Where the neighbour's clock
arrives earlier than the reference by more than the delay of the capturing
path, the block will need hold repair that the unit runs do not show.
