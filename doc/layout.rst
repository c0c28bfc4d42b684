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
already peaks at 10.1 GB, so the large ones run alone.

A unit settings file includes ``syn/config.mk`` and then sets only the top
module (``DESIGN_NAME``), the short name of the run (``DESIGN_NICKNAME``) and
the floorplan (``CORE_UTILIZATION``, ``PLACE_DENSITY``, and the pin spacing
``PLACE_PINS_ARGS`` where a unit has many ports). A unit whose ports need
more edge than its cells give it (``weight_csr`` with 3,118 ports and
``weight_maint_pick`` with 2,960 and ``deskew_control`` with 1,682) sets ``DIE_AREA`` and ``CORE_AREA``
instead of ``CORE_UTILIZATION``, so that its pins sit three to four tracks
apart. Everything else, from the synthesis
frontend to the corners, comes from the shared configuration.
``PNR_STAGE`` stops the flow after an ORFS target (``PNR_STAGE=cts``, for
example), to try a floorplan. Such a run prints no summary and never counts
as a layout.
OpenROAD at times crashes in its multi-threaded timing search (signal 6 or
11 with ``sta::DispatchQueue`` in the stack). The flow is make-based, so the script
then runs the stage that crashed again on one thread and goes on with the
rest on all cores. It keeps each crash log as ``flow-crash-N.log`` and gives a
unit at most three such repeats. Any other failure fails the unit.
``quant`` crashed this way at the end of clock tree synthesis in two runs on
one RTL (signal 6, then 11).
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
zero minimum input delay, a repair to 0 ps left ``link_lane``, ``encoder_seq``
and ``deskew_lane`` between 0.1 ps and 4.1 ps short at BC on the routed
parasitics.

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
valid bits, and the read of its slot, with 19 ports of 225 bits and 5,685
cells in its layout. The control part (``sae_deskew_control``) holds the
read schedule, the capture, gap, clear and drop lines, the lane masks and
errors, the crossing start, the lane stream with its beat control and the
eight-to-one lane select of the read data, with 26 ports of 1,682 bits and
4,125 cells in its layout. Where a part is repeated we lay out one copy,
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

The table below gives the ``make pnr`` runs that hold for the current RTL
and the budget table of 2b42a92. That table takes the budgets of the bank
slices and the bank write decode from the netlist of bb33feb, those of the
deskew lane and control parts, the maintenance read pick and the
maintenance pipeline from the netlist of a0c0670, and keeps the entries of
the table of d2e159c for every other unit (see "Unit port budgets" in the
implementation document). The ``rtl/`` of a0c0670 differs from the current
one only in the weight CSR and its queue, whose entries the table keeps. A
run holds where its module files are those of the current RTL and its
entries in the current table are the same as, or looser than, in the table
it ran with. ``weight_maint_pick`` ran on f1f09f6 and ``weight_maintenance``
and ``deskew_lane`` on 2524ca8, whose tables have the same entries for them,
and ``weight_bank_slice`` and ``weight_bank_decode`` on 2b42a92. The module
files of every other unit in the table are those of 953700b. Most of these
runs used 3853afe with the table of 19fc361. ``encoder_period`` and
``bypass_booking`` ran on 7683857 with the table of 913fc16, whose entries
for them are the same. ``calib`` and ``zero_sup`` ran on 953700b, and
``axil_decoder``, ``weight_init`` and ``weight_port_slice`` on 2d63691 with
the table of that commit. ``link_rx`` and ``formatter`` ran with the table of
2d63691 on aae28de and 5eec309, and ``weight_swap`` and ``weight_port_ctrl``
on fecfef0 and d2e159c.

Every run in these tables was made with a minimum input delay of 50 ps, while
the SDC gives a laid-out unit 0 ps. Their hold figures therefore count
on 50 ps in front of each input port that the driving unit does not promise,
and they stand for the block only once each unit is laid out again with hold
repaired from 0 ps.

The module files of ``deskew_lane``, ``deskew_control``, ``link_align`` and
``timing`` have changed since their runs (one frame per crossing in the
deskew lanes, alignment participants that follow ``LANE_EN``, the bank-swap
cutoff), and ``link_rx`` contains ``link_align``, so the runs of these five
stand for an earlier RTL.

Slack is in picoseconds, area in square micrometres, peak memory in GB and
the run time in minutes. Most units ran on one or two threads, several at a
time beside larger runs, so their run times are those of a loaded machine.
Cells are the synthesized count, and utilization is the cell area over the
core area after placement and timing repair. Every signal net of every unit
in the table is routed.

.. list-table:: ``make pnr`` on the current RTL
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
     - 14
     - 60.4 %
     - +194.9
     - +373.4
     - +34.5
     - +41.0
     - 0
     - 0.9
     - 4
     - pass
     - ``2d63691``
   * - ``encoder_period``
     - 166
     - 34
     - 57.0 %
     - +130.0
     - +216.4
     - +47.7
     - +48.4
     - 0
     - 0.9
     - 3
     - pass
     - ``7683857``
   * - ``weight_scrubber``
     - 167
     - 32
     - 56.0 %
     - 0.0 (1)
     - 0.0
     - +41.9
     - +46.1
     - 0
     - 0.9
     - 3
     - pass
     - ``3853afe``
   * - ``weight_swap``
     - 353
     - 58
     - 53.7 %
     - 0.0 (1)
     - 0.0
     - +45.2
     - +48.1
     - 0
     - 0.9
     - 3
     - pass
     - ``fecfef0``
   * - ``weight_scrub_pacing``
     - 374
     - 60
     - 53.0 %
     - 0.0 (1)
     - 0.0
     - +31.8
     - +39.1
     - 0
     - 0.9
     - 3
     - pass
     - ``3853afe``
   * - ``bypass_input``
     - 459
     - 105
     - 61.5 %
     - +286.5
     - +358.9
     - +22.9
     - +35.1
     - 0
     - 0.9
     - 6
     - pass
     - ``3853afe``
   * - ``csr_slave``
     - 485
     - 91
     - 51.9 %
     - 0.0 (1)
     - 0.0
     - +34.3
     - +43.2
     - 0
     - 0.9
     - 5
     - pass
     - ``3853afe``
   * - ``secded_dec``
     - 523
     - 76
     - 53.3 %
     - +96.2
     - +496.3
     - +138.5
     - +93.4
     - 0
     - 0.9
     - 3
     - pass
     - ``3853afe``
   * - ``encoder_operands``
     - 1,149
     - 228
     - 55.5 %
     - +203.7
     - +259.8
     - +67.3
     - +51.5
     - 0
     - 1.1
     - 13
     - pass
     - ``3853afe``
   * - ``weight_port_slice``
     - 1,271
     - 205
     - 53.6 %
     - 0.0 (1)
     - +104.8
     - +49.0
     - +44.1
     - 0
     - 1.1
     - 13
     - pass
     - ``2d63691``
   * - ``encoder_seq``
     - 1,637
     - 328
     - 57.7 %
     - 0.0 (1)
     - 0.0
     - +62.4
     - +46.5
     - 0
     - 1.1
     - 11
     - pass
     - ``3853afe``
   * - ``weight_counters``
     - 1,761
     - 336
     - 52.1 %
     - 0.0 (1)
     - 0.0
     - +48.0
     - +44.6
     - 0
     - 1.1
     - 15
     - pass
     - ``3853afe``
   * - ``link_lane``
     - 1,791
     - 308
     - 51.7 %
     - +474.4
     - +654.6
     - +33.2
     - +36.9
     - 0
     - 1.1
     - 13
     - pass
     - ``3853afe``
   * - ``encoder_hidden``
     - 1,820
     - 329
     - 52.0 %
     - +213.4
     - +258.9
     - +80.5
     - +37.3
     - 0
     - 1.1
     - 12
     - pass
     - ``3853afe``
   * - ``regfile``
     - 3,186
     - 699
     - 48.6 %
     - 0.0 (1)
     - 0.0
     - +47.2
     - +47.9
     - 0
     - 3.1
     - 29
     - pass
     - ``3853afe``
   * - ``requant_lane``
     - 3,937
     - 487
     - 46.1 %
     - 0.0 (1)
     - 0.0
     - +37.4
     - +14.1
     - 0
     - 1.5
     - 15
     - pass
     - ``3853afe``
   * - ``timing``
     - 4,160
     - 690
     - 50.1 %
     - 0.0 (1)
     - 0.0
     - +39.9
     - +41.8
     - 0
     - 3.2
     - 36
     - pass
     - ``3853afe``
   * - ``bypass_booking``
     - 4,210
     - 783
     - 23.4 %
     - 0.0 (1)
     - 0.0
     - +58.5
     - +41.3
     - 0
     - 2.7
     - 30
     - pass
     - ``7683857``
   * - ``quant``
     - 4,398
     - 786
     - 53.2 %
     - 0.0 (1)
     - 0.0
     - +43.3
     - +29.3
     - 0
     - 2.2
     - 18
     - pass
     - ``3853afe``
   * - ``weight_port_ctrl``
     - 4,945
     - 881
     - 51.5 %
     - 0.0 (1)
     - 0.0
     - +31.7
     - +46.6
     - 0
     - 3.0
     - 44
     - pass
     - ``d2e159c``
   * - ``axil_decoder``
     - 5,377
     - 1,084
     - 53.7 %
     - 0.0 (1)
     - 0.0
     - +43.3
     - +42.4
     - 0
     - 3.2
     - 51
     - pass
     - ``2d63691``
   * - ``weight_bank_slice``
     - 2,328
     - 493
     - 49.0 %
     - 0.0 (1)
     - 0.0
     - +90.9
     - +59.4
     - 0
     - 3.4
     - 12
     - pass
     - ``2b42a92``
   * - ``weight_bank_decode``
     - 684
     - 118
     - 11.0 %
     - +5.2
     - +129.3
     - +133.2
     - +90.8
     - 0
     - 0.9
     - 2
     - pass
     - ``2b42a92``
   * - ``weight_maint_pick``
     - 6,131
     - 780
     - 4.0 %
     - +117.8
     - +465.7
     - +220.1
     - +129.8
     - 0
     - 4.8
     - 11
     - pass
     - ``f1f09f6``
   * - ``weight_maintenance``
     - 6,269
     - 995
     - 51.1 %
     - 0.0 (1)
     - 0.0
     - +42.4
     - +46.7
     - 0
     - 3.6
     - 19
     - pass
     - ``2524ca8``
   * - ``deskew_lane``
     - 5,685
     - 1,123
     - 51.2 %
     - 0.0 (1)
     - 0.0
     - +43.6
     - +38.2
     - 0
     - 2.8
     - 41
     - pass
     - ``2524ca8``
   * - ``zero_sup``
     - 5,240
     - 802
     - 48.8 %
     - +793.7
     - +1178.8
     - +36.0
     - +40.5
     - 0
     - 3.2
     - 56
     - pass
     - ``953700b``
   * - ``encoder_column``
     - 5,815
     - 660
     - 45.9 %
     - +79.4
     - +136.9
     - +56.9
     - +48.9
     - 0
     - 2.1
     - 8
     - pass
     - ``3853afe``
   * - ``encoder_out``
     - 5,896
     - 956
     - 51.7 %
     - +181.1
     - +251.7
     - +35.6
     - +40.3
     - 0
     - 4.9
     - 34
     - pass
     - ``3853afe``
   * - ``sort8``
     - 6,917
     - 1,073
     - 48.5 %
     - +114.1
     - +206.6
     - +43.4
     - +33.7
     - 0
     - 3.1
     - 16
     - pass
     - ``3853afe``
   * - ``clock_ctrl``
     - 7,133
     - 1,349
     - 51.2 %
     - 0.0 (1)
     - 0.0
     - +41.7
     - +43.2
     - 0
     - 3.3
     - 24
     - pass
     - ``3853afe``
   * - ``trigger``
     - 10,300
     - 1,552
     - 49.0 %
     - 0.0 (1)
     - 0.0
     - +45.7
     - +37.4
     - 0
     - 3.6
     - 22
     - pass
     - ``3853afe``
   * - ``requant_readahead``
     - 10,624
     - 1,732
     - 50.3 %
     - +82.4
     - +204.6
     - +35.0
     - +38.9
     - 0
     - 3.6
     - 62
     - pass
     - ``3853afe``
   * - ``top_merge``
     - 13,628
     - 1,954
     - 46.9 %
     - +92.1
     - +142.5
     - +43.9
     - +41.9
     - 0
     - 4.7
     - 36
     - pass
     - ``3853afe``
   * - ``calib``
     - 39,957
     - 7,145
     - 53.6 %
     - 0.0 (1)
     - 0.0
     - +8.2
     - +1.5
     - 0
     - 13.9
     - 116
     - pass
     - ``953700b``
   * - ``link_rx``
     - 26,444
     - 4,976
     - 51.2 %
     - 0.0 (1)
     - 0.0
     - +18.7
     - +25.2
     - 0
     - 10.3
     - 60
     - pass
     - ``aae28de``
   * - ``formatter``
     - 28,496
     - 5,863
     - 49.7 %
     - 0.0 (1)
     - 0.0
     - +54.0
     - +25.6
     - 0
     - 11.5
     - 103
     - pass
     - ``5eec309``

(1) The worst setup path ends at the enable latch of a clock gate, which
borrows time from the gating check behind it and so reports 0.0 ps. The
corner report gives only the worst path, so we read the other checks out of
the final database of each of these runs with OpenROAD, with propagated
clocks and the extracted parasitics, in a step outside ``make pnr``. Every
one keeps positive slack:

.. list-table:: Worst setup slack behind the borrowing latches, WC / BC (ps)
   :header-rows: 1

   * - Unit
     - To flops
     - Gating checks
     - To outputs
   * - ``weight_scrubber``
     - +503.8 / +621.3
     - +453.5 / +595.9
     - +60.2 / +145.4
   * - ``weight_swap``
     - +634.8 / +896.6
     - +486.5 / +832.4
     - +18.1 / +119.3
   * - ``weight_scrub_pacing``
     - +602.7 / +665.5
     - +794.2 / +1128.8
     - +413.9 / +537.5
   * - ``csr_slave``
     - +661.0 / +710.8
     - +918.1 / +1105.3
     - +314.8 / +383.3
   * - ``weight_port_slice``
     - +792.5 / +1291.3
     - +859.1 / +1121.2
     - +195.8 / +632.8
   * - ``encoder_seq``
     - +860.3 / +949.9
     - +854.0 / +1117.0
     - +323.1 / +445.7
   * - ``weight_counters``
     - +368.6 / +593.9
     - +359.2 / +573.2
     - +605.8 / +897.8
   * - ``regfile``
     - +12.8 / +370.4
     - +443.9 / +638.2
     - +281.2 / +361.8
   * - ``requant_lane``
     - +155.5 / +768.5
     - +237.2 / +788.2
     - +870.8 / +903.6
   * - ``timing``
     - +321.4 / +926.2
     - +285.1 / +965.5
     - +241.5 / +433.5
   * - ``bypass_booking``
     - +82.2 / +575.1
     - +111.5 / +585.7
     - +793.6 / +936.3
   * - ``quant``
     - +728.9 / +986.4
     - +606.5 / +914.8
     - +316.0 / +602.6
   * - ``weight_port_ctrl``
     - +67.2 / +507.1
     - +92.3 / +516.9
     - +144.0 / +240.5
   * - ``axil_decoder``
     - +276.0 / +537.5
     - +222.5 / +506.2
     - +335.7 / +532.1
   * - ``weight_bank_slice``
     - +128.8 / +401.8
     - +228.2 / +438.5
     - +286.1 / +364.2
   * - ``weight_maintenance``
     - +407.6 / +641.9
     - +449.2 / +768.7
     - +54.5 / +162.2
   * - ``deskew_lane``
     - +491.8 / +929.4
     - +664.9 / +1041.0
     - +280.9 / +535.3
   * - ``clock_ctrl``
     - +435.4 / +759.9
     - +244.6 / +660.1
     - +307.4 / +452.5
   * - ``trigger``
     - +524.4 / +946.1
     - +632.2 / +975.9
     - +405.9 / +467.9
   * - ``calib``
     - +273.1 / +892.7
     - +281.7 / +1062.9
     - +141.0 / +232.8
   * - ``link_rx``
     - +431.5 / +937.7
     - +654.3 / +989.4
     - +350.0 / +452.9
   * - ``formatter``
     - +6.9 / +834.7
     - +271.9 / +985.5
     - +699.9 / +1116.3

The closest are the flops of ``regfile`` and ``formatter``, with +12.8 ps
and +6.9 ps at WC behind their borrowing latches.

``quant``, ``trigger``, ``calib``, ``requant_lane`` and ``requant_readahead``
run every stage without CRPR
(``no_crpr.tcl``), with the clock latency balancer kept, because OpenROAD's
timing engine stops in its CRPR search (``sta::CheckCrpr::findCrpr``) under
the borrowing of a clock-gate latch. The analysis is then more pessimistic,
never less. On ``quant`` this happened in several runs of earlier commits, and
a run on 4c897c4 that also left out the balancer stopped in hold repair after
clock tree synthesis (worst -181 ps at the gated bypass register, whose tree
was then about 200 ps deeper than the ungated reference flop). The first run
of ``trigger`` on 0f5298b and the first of ``requant`` on cdfb5c3 stopped in
clock tree synthesis in the same search, on two threads and again on one,
and the second run of ``trigger``, without CRPR, passed.
``clock_ctrl`` stopped there too, and in the final report, and passed when
the script repeated each stage on one thread.

Layouts with the zero minimum input delay
-----------------------------------------

The units below ran on d00f499 with the current SDC, whose minimum input
delay of a laid-out unit is 0 ps, and with the budget table of 2b42a92. The
table derived from the netlist of d00f499 came later, so these runs must be
made again with it. The worst setup slack of 0.0 ps again ends at a borrowing
enable latch, and the checks behind the latches were not read out of these
runs.

.. list-table:: ``make pnr`` on d00f499 with the table of 2b42a92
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
   * - ``timing``
     - 4,086
     - 686
     - 50.1 %
     - 0.0
     - 0.0
     - +15.4
     - +4.2
     - 0
     - 2.1
     - 16
     - pass
   * - ``link_align``
     - 4,216
     - 677
     - 50.0 %
     - 0.0
     - +49.7
     - +2.6
     - +3.1
     - 0
     - 2.1
     - 13
     - pass
   * - ``deskew_control``
     - 4,292
     - 742
     - 32.5 %
     - -12.5
     - +130.9
     - +8.2
     - +2.6
     - 0
     - 2.6
     - 16
     - fail
   * - ``deskew_lane``
     - 5,988
     - 1,156
     - 50.6 %
     - 0.0
     - 0.0
     - +14.1
     - +4.5
     - 0
     - 2.8
     - 49
     - pass

The ``deskew_control`` run is a third attempt on a new RTL after the two
misses below, and it misses on the same path from ``lane_read_data`` through
the lane select to ``energy_beat``.

Layouts with an earlier budget table
------------------------------------

The unit below last ran with the budget table derived from the netlist of
6262199, on the commit named, whose module files are the same as in the
current RTL. The current table keeps every entry of ``link_align`` the same
or looser, so its layout holds.

.. list-table:: ``make pnr`` with the table of 6262199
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
   * - ``link_align``
     - 4,041
     - 661
     - 50.2 %
     - 0.0 (1)
     - +48.4
     - +43.7
     - +50.9
     - 0
     - 3.5
     - 15
     - pass
     - ``0f5298b``


.. list-table:: Worst setup slack behind the borrowing latches, table of 6262199, WC / BC (ps)
   :header-rows: 1

   * - Unit
     - To flops
     - Gating checks
     - To outputs
   * - ``link_align``
     - +451.1 / +1040.7
     - +776.1 / +1109.7
     - +327.5 / +448.8

The units below have no layout on the current RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - State
   * - ``deskew_control``
     - 4,125 and 1,682 ports
     - a miss after two attempts, both with the table of 2524ca8, routed with
       no DRC violation and positive hold slack at both corners. The first,
       on 2524ca8 on a 64 um die, missed WC setup by 9.3 ps (+53.4 ps BC
       hold, 2.9 GB, 28 minutes) and the second, on 9a9e8ff on a 50 um die,
       by 13.5 ps. Both worst paths run straight through the part, from
       ``lane_read_data`` (due at 1,030 ps) through the lane select to
       ``energy_beat`` (required 1,210 ps before the edge), which leaves the
       select 260 ps. A run of the first settings, at 45 % utilization,
       stopped at pin placement because its die had too little edge for the
       pins, and is not counted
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
