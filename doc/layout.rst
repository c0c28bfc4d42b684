Sigtuna-AE layout
=================

The whole block comes to far more standard cells on ASAP7 than the OpenROAD
flow scripts take in one piece on our machines, where about 40,000 cells is
the practical limit. We therefore lay it out unit by unit. Each unit is one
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
``flow`` folder of OpenROAD-flow-scripts. Run one layout at a time, because a
unit of 40,000 cells needs about 12 GB.

A unit settings file includes ``syn/config.mk`` and then sets only the top
module (``DESIGN_NAME``), the short name of the run (``DESIGN_NICKNAME``) and
the floorplan (``CORE_UTILIZATION``, ``PLACE_DENSITY``, and the pin spacing
``PLACE_PINS_ARGS`` where a unit has many ports). A unit whose ports need
more edge than its cells give it (``weight_csr`` with 3,119 ports and
``weight_maintenance`` with 6,032) sets ``DIE_AREA`` and ``CORE_AREA``
instead of ``CORE_UTILIZATION``. Everything else, from the synthesis
frontend to the corners, comes from the shared configuration.
``PNR_STAGE`` stops the flow after an ORFS target (``PNR_STAGE=cts``, for
example), to try a floorplan. Such a run prints no summary and never counts
as a layout.
The script writes the commit of the sources into ``commit.txt`` in the work
folder before it starts, with a ``+`` when ``rtl/``, ``syn/`` or the script
differ from that commit, and the summary shows it next to the figures.

The layout run sets ``SAE_TIME_RESETS=1``, so reset recovery and removal are
timed from the start. ``make synth`` leaves them out because the reset nets
are still unbuffered in its netlist, but the flow buffers them after global
placement and the sign-off figures must include them.

Port delays in layout
---------------------

``syn/constraints.sdc`` gives every input a minimum delay of 50 ps and every
output 0 ps. The maximum delay is the port's budget, which is 500 ps unless
``syn/budgets.tcl`` lists the port for the unit being laid out (see "Unit
port budgets" in the implementation document). Each listed port that was
applied is named in the synthesis log of the run, for example
``constraints: output data 0 63 budget 1110 ps on 64 ports`` in
``logs/asap7/secded_dec/base/1_synth.log``. ``make synth`` measures the
delays from the ideal clock edge. Once the clock tree is built, though, a flop that captures
straight from an input port sees the whole insertion delay of its tree, while
the neighbour that drives the port in the block sits on the same tree and
launches just as late. Measured from the ideal edge, the 50 ps minimum delay
would show hold violations that the block does not have.

When ``SAE_TIME_RESETS=1``, the SDC therefore measures every port delay from
the clock pin of one of the unit's own flops on the ungated clock (the first
by name, given in the floorplan log as ``constraints: port delays from ...``).
The budgets keep their values, and the reference follows the insertion delay
of each corner. Before clock tree synthesis the clock is ideal and the
reference pin adds nothing. A unit without an ungated flop is measured from
its first gated flop.

``sae_quant`` shows the effect. Its bypass register ``byp_beat`` loads
``energy_beat.energy`` through one input buffer on the gated ``byp_clk``,
whose tree is about 250 ps deep at WC and 150 ps at BC. Measured from the
ideal edge, 622 endpoints failed hold after clock tree synthesis (worst
-183 ps at WC, -91 ps at BC), and hold repair gave up after 1,071 buffers.
Measured from the reference flop (215 ps at WC, 117 ps at BC), the same path
has +32 ps at WC and +26 ps at BC before any repair, and the flow found no
hold violation to repair.

Setup on port paths loses about the same insertion delay, because the
neighbour now launches as late as the reference flop. ``link_lane`` went from
+1169.6 ps to +641.1 ps at WC, partly for this reason and partly because its
RTL changed between the two runs.

Pass criteria
-------------

A unit passes when all of the following hold after the final report:

* every signal net is routed,
* the detailed router reports no DRC violation,
* no setup or hold slack is negative at the slow (WC) or the fast (BC) corner,
* the clock period is 2500 ps (400 MHz).

The final timing uses the parasitics that OpenRCX extracts from the routed
layout.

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
contains. Where a part is repeated we lay out one copy, for example one of
the 32 encoder columns or one of the three merge nodes of the bypass. Cell
counts are those of the latest layout run, or rounded from synthesis for the
units not laid out yet.

Each part is laid out at its own default parameters, and these are the
parameters of its instances in ``sae_top`` with one exception.
``sae_regfile`` defaults to 16 words of 72 bits, while a weight bank holds
files of 10 words (weight slices) and 6 words (bias slices) of 72 bits. The
``regfile`` layout is therefore larger than any file of a bank, and its read
multiplexer has one more level. The deskew buffer uses the same module at
8 words of 16 bits, and the formatter's buffers are laid out with the
formatter.

``sae_secded_dec`` is purely combinational. Its layout has no clock tree,
and the SDC clock becomes a virtual clock, so only the paths from the
codeword inputs to the outputs are timed. The inputs keep 500 ps and the
outputs are listed with 1,090 ps to 1,170 ps, so the decoder gets 830 ps
(to ``err_double``) to 910 ps (to ``err_single``) of the period. With
these budgets ``make pnr PNR_UNITS=secded_dec`` on 293a0e4 met setup at WC
with 70.4 ps of slack, on the path from ``code[59]`` to ``err_double``
(760 ps in the decoder).

.. list-table::
   :header-rows: 1

   * - Settings
     - Top
     - Part of
     - Cells
   * - ``csr_slave``
     - ``sae_csr_slave``
     - calibration, its slow-control port
     - 271
   * - ``secded_dec``
     - ``sae_secded_dec``
     - weight array port, one of 40 decoders
     - 523
   * - ``encoder_seq``
     - ``sae_encoder_seq``
     - encoder
     - 1,032
   * - ``link_lane``
     - ``sae_link_lane``
     - link receiver, one of eight lanes
     - 1,739
   * - ``weight_counters``
     - ``sae_weight_counters``
     - weight store
     - 1,761
   * - ``encoder_hidden``
     - ``sae_encoder_hidden``
     - encoder
     - 2,957
   * - ``regfile``
     - ``sae_regfile``
     - weight bank, at 16 words instead of 10 or 6
     - 3,507
   * - ``timing``
     - ``sae_timing``
     - whole unit
     - 3,985
   * - ``quant``
     - ``sae_quant``
     - whole unit
     - 3,853
   * - ``link_align``
     - ``sae_link_align``
     - link receiver
     - 3,868
   * - ``zero_sup``
     - ``sae_zero_sup``
     - bypass
     - 5,441
   * - ``encoder_column``
     - ``sae_encoder_column``
     - encoder array, one of 32 columns
     - 5,877
   * - ``axil_decoder``
     - ``sae_axil_decoder``
     - whole unit, with its two queues
     - 5,377
   * - ``clock_ctrl``
     - ``sae_clock_ctrl``
     - whole unit
     - 6,937
   * - ``sort8``
     - ``sae_sort8``
     - bypass
     - 6,977
   * - ``trigger``
     - ``sae_trigger``
     - whole unit
     - 7,398
   * - ``encoder_out``
     - ``sae_encoder_out``
     - encoder
     - 9,500
   * - ``top_merge``
     - ``sae_top_merge``
     - bypass, one of three merge nodes
     - 13,800
   * - ``weight_maintenance``
     - ``sae_weight_maintenance``
     - weight store
     - 17,000
   * - ``weight_csr``
     - ``sae_weight_csr``
     - weight store
     - 24,000
   * - ``link_rx``
     - ``sae_link_rx``
     - whole unit
     - 26,186
   * - ``formatter``
     - ``sae_formatter``
     - whole unit
     - 28,000
   * - ``requant``
     - ``sae_requant``
     - whole unit
     - 33,000

Results
-------

All figures below were measured by ``make pnr`` on a shared and heavily
loaded machine, so the run times are only a guide. Slack is in picoseconds,
area in square micrometres and peak memory in GB. Cells are the synthesized
count, and utilization is the cell area over the core area after placement
and timing repair. The commit is that of the RTL and the settings in the run.
The clock-gating changes to ``sae_tmr_reg`` and the other units came in with
``e9ab87a``, and the runs at ``037ae00``, ``8dbc0b0``, ``f76a3d2``,
``4a5bb73``, ``6fd05bf`` and ``d36b6b9`` are on that RTL. ``485e188`` then
built the triplicated registers written in every cycle without a clock gate.
The runs at ``c3678f9`` and later, which include every part, are on the RTL
with that change. The ``trigger`` run at ``ced70a5`` also has
``sae_gated_reg`` for the registers that load on a single enable. The runs
at ``22c6af7`` and ``450121e`` are on the RTL from before the clock gates.
Two RTL changes came after ``ced70a5``: the STATUS bits at a bank swap
(``sae_timing``, and the bank-swap logic of the weight store) and one shared
zero-flag register in ``sae_encoder_seq`` and ``sae_encoder_array``. The
``timing`` run at ``4a22d43`` has both, and the ``encoder_seq`` layout is
on the RTL before them. Every other laid-out unit has the same RTL as the
current state.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Util.
     - WC setup WNS
     - WC setup TNS
     - BC setup
     - WC hold
     - BC hold
     - DRC
     - Unrouted
     - Run time
     - Peak memory
     - Result
     - Commit
   * - ``csr_slave``
     - 271
     - 39
     - 52.3 %
     - +1245.8
     - 0.0
     - +1388.0
     - +28.1
     - +37.8
     - 0
     - 0
     - 3 min
     - 1.0
     - pass
     - ``9a7a262``
   * - ``secded_dec``
     - 523
     - 76
     - 53.3 %
     - +737.4
     - 0.0
     - +1149.2
     - +138.9
     - +93.5
     - 0
     - 0
     - 3 min
     - 1.0
     - pass
     - ``9a7a262``
   * - ``encoder_seq``
     - 1,032
     - 205
     - 58.3 %
     - +264.1
     - 0.0
     - +517.7
     - +54.9
     - +37.3
     - 0
     - 0
     - 10 min
     - 1.3
     - pass
     - ``7d7dc27``
   * - ``link_lane``
     - 1,739
     - 305
     - 51.4 %
     - +641.1
     - 0.0
     - +980.1
     - +44.3
     - +40.5
     - 0
     - 0
     - 8 min
     - 1.6
     - pass
     - ``037ae00``
   * - ``weight_counters``
     - 1,761
     - 336
     - 52.1 %
     - +507.8
     - 0.0
     - +630.4
     - +44.5
     - +42.5
     - 0
     - 0
     - 10 min
     - 1.5
     - pass
     - ``e9ab87a``
   * - ``encoder_hidden``
     - 2,957
     - 466
     - 48.9 %
     - +448.0
     - 0.0
     - +602.9
     - +43.9
     - +42.7
     - 0
     - 0
     - 20 min
     - 1.8
     - pass
     - ``7d7dc27``
   * - ``regfile``
     - 3,507
     - 706
     - 48.6 %
     - +630.6
     - 0.0
     - +683.5
     - +64.3
     - +54.6
     - 0
     - 0
     - 57 min
     - 3.2
     - pass
     - ``7d7dc27``
   * - ``quant``
     - 3,853
     - 695
     - 52.1 %
     - +544.9
     - 0.0
     - +639.4
     - +64.8
     - +33.8
     - 0
     - 0
     - 17 min
     - 2.0
     - pass
     - ``f76a3d2``
   * - ``link_align``
     - 3,868
     - 652
     - 50.5 %
     - +165.8
     - 0.0
     - +479.2
     - +49.4
     - +46.8
     - 0
     - 0
     - 15 min
     - 2.2
     - pass
     - ``8dbc0b0``
   * - ``timing``
     - 3,985
     - 636
     - 49.7 %
     - 0.0 (2)
     - 0.0
     - +8.5 (2)
     - +45.6
     - +38.1
     - 0
     - 0
     - 19 min
     - 2.0
     - pass
     - ``4a5bb73``
   * - ``timing``
     - 3,983
     - 637
     - 49.8 %
     - 0.0 (2)
     - 0.0
     - +55.7 (2)
     - +47.0
     - +39.1
     - 0
     - 0
     - 31 min
     - 1.9
     - pass
     - ``4a22d43``
   * - ``axil_decoder``
     - 5,377
     - 1,083
     - 53.6 %
     - +340.8
     - 0.0
     - +562.0
     - +38.0
     - +37.2
     - 0
     - 0
     - 81 min
     - 2.6
     - pass
     - ``632dbf9``
   * - ``zero_sup``
     - 5,441
     - 817
     - 48.9 %
     - +1378.8
     - 0.0
     - +1684.7
     - +31.5
     - +39.3
     - 0
     - 0
     - 27 min
     - 3.4
     - pass
     - ``7d7dc27``
   * - ``encoder_column``
     - 5,877
     - 675
     - 45.9 %
     - +454.4
     - 0.0
     - +608.4
     - +51.9
     - +48.9
     - 0
     - 0
     - 12 min
     - 2.2
     - pass
     - ``d36b6b9``
   * - ``clock_ctrl``
     - 6,937
     - 1,282
     - 50.7 %
     - +242.2
     - 0.0
     - +514.8
     - +48.3
     - +38.6
     - 0
     - 0
     - 30 min
     - 3.6
     - pass
     - ``6fd05bf``
   * - ``sort8``
     - 6,977
     - 1,036
     - 46.7 %
     - +1083.4
     - 0.0
     - +1525.3
     - +41.7
     - +40.7
     - 0
     - 0
     - 30 min
     - 2.8
     - pass
     - ``7d7dc27``
   * - ``trigger``
     - 7,246
     - 1,129
     - 49.3 %
     - +217.9
     - 0.0
     - +510.5
     - +61.1
     - +32.4
     - 0
     - 0
     - 20 min
     - 3.1
     - pass
     - ``c3678f9``
   * - ``trigger``
     - 7,398
     - 1,146
     - 48.9 %
     - +176.0
     - 0.0
     - +494.4
     - +46.1
     - +38.2
     - 0
     - 0
     - 74 min
     - 3.4
     - pass
     - ``ced70a5``
   * - ``top_merge``
     - 13,907
     - 1,930
     - 46.3 %
     - +963.0
     - 0.0
     - +1478.8
     - +36.5
     - +39.1
     - 0
     - 0
     - 184 min
     - 4.6
     - pass
     - ``83199f4``
   * - ``link_rx``
     - 26,186
     - 4,921
     - 51.2 %
     - +213.2
     - 0.0
     - +477.8
     - +26.8
     - +27.5
     - 0
     - 0
     - 172 min
     - 10.1
     - pass
     - ``632dbf9``
   * - ``quant``
     - 4,104
     - 699
     - 51.5 %
     - +623.1
     - 0.0
     - +680.9
     - +50.3
     - +29.0
     - 0
     - 0
     - 35 min
     - 3.2
     - pass
     - ``22c6af7``
   * - ``trigger``
     - 7,842
     - 1,144
     - 47.7 %
     - +727.6
     - 0.0
     - +732.0
     - +49.5
     - +39.1
     - 0
     - 0
     - 34 min
     - 6.0
     - pass
     - ``450121e``
   * - ``link_lane``
     - 1,919
     - 318
     - 51.4 %
     - +1169.6
     - 0.0
     - +1359.7
     - +3.9
     - +24.7
     - 0
     - 0
     - 8 min
     - 1.7
     - pass
     - ``997e308`` (1)
   * - ``encoder_column``
     - 5,620
     - 646
     - 45.7 %
     - +496.5
     - 0.0
     - +686.7
     - +0.2
     - +16.5
     - 0
     - 0
     - 19 min
     - 2.5
     - pass
     - ``997e308`` (1)
   * - ``axil_decoder``
     - 6,325
     - 1,136
     - 51.2 %
     - +1062.3
     - 0.0
     - +1357.3
     - +16.7
     - +21.3
     - 0
     - 0
     - 33 min
     - 3.8
     - pass
     - ``997e308`` (1)

(1) These runs are from an earlier round, on three threads and with the port
delays still measured from the ideal clock edge. Their worst hold slack is
at WC, where the flow's hold repair covered the clock insertion delay with
buffers.

(2) The worst setup slack of ``timing`` is at the enable latches of the
``u_events`` clock gate, which borrow time from the gating check. The input
``align_req`` reaches the enable through about 28 cells, and at WC the latch
borrows 845 ps, which leaves +170.3 ps at the gating check of the AND. The
corner report of the run at ``4a22d43`` gives only the worst slack, so its
gating-check margin was not read.

``quant`` failed on its first attempt, in clock tree synthesis, because hold
repair reached the flow's buffer limit (see `Port delays in layout`_). With
the port delays measured from the reference flop it needed no hold buffer,
on the RTL from before and after the clock-gating changes. The first attempt
at ``trigger`` was stopped in detailed routing by the kernel's out-of-memory
killer while the shared machine was full. On the second attempt it needed no
hold buffer either (the first had inserted 345), and the detailed router
peaked at 6.0 GB, far more than its 7,842 cells suggest. On the clock-gating
RTL it passed again, with 7,246 cells and a peak of 3.1 GB, and at
``ced70a5`` with 7,398 cells and a peak of 3.4 GB.

The detailed router took most of every run, for example 28 of the 35 minutes
of the first ``quant`` run, and used little more than one thread on the
loaded machine.

The first attempt at ``formatter`` (at ``ced70a5``) was stopped in detailed
routing by the kernel's out-of-memory killer at 8.4 GB, while the shared
machine was full. The second attempt (ff8c577, with the budget table) was
stopped for time in detailed routing. Its first pass had reached 80% with
5,859 violations after 47 minutes at 10.2 GB, and clock-tree synthesis had
left no negative slack.

``encoder_out`` was laid out with its budgets on 288bd03: 8,471 cells at
49.5 % utilization, WC setup +180.8 ps, BC hold +41.0 ps, BC setup
+406.9 ps, 0 DRC, 39 minutes and 3.7 GB at peak.

The first attempt at ``weight_maintenance`` stopped at pin placement. Its
6,031 ports need more than the 2,652 pin slots around the die of a 45 %
floorplan with the pins two tracks apart. At 20 % utilization and with a pin
allowed on every track there are 7,940 slots, and the floorplan and pin
placement of the first attempt's netlist pass with these settings. The unit
has not been laid out with them yet.

The ``regfile`` part took far longer than its 3,507 cells suggest. Global
routing found no overflow, but the first pass of the detailed router left
about 1,000 violations among the 1,152 flops and their read multiplexer, and
clearing them took 52 of the 57 minutes. The ``zero_sup`` run was paused
for two minutes in detailed routing, to free its two cores for the pin
placement check of ``weight_maintenance``, and its run time includes the
pause.

Units with settings but no layout
---------------------------------

``weight_maintenance``, ``weight_csr``, ``formatter`` and ``requant`` have
settings files but no layout yet. ``weight_csr`` now takes a die of
140 um by 140 um and ``weight_maintenance`` one of 220 um by 220 um, sized
by their ports, and runs of both through global routing (``PNR_STAGE``,
with the repair steps skipped) found no overflow, with about half the M2
and M3 use of the earlier ``weight_csr`` floorplan. A run of 15,000 to 35,000 cells takes
hours and must not start while less than 12 GB of memory is available. For
example, ``link_rx`` (26,186 cells) took 172 minutes on four threads and
peaked at 10.1 GB.

Units past 40,000 cells
-----------------------

These units cannot be laid out whole with this flow, so they are covered by
the layouts of their parts. What is left is the unit's own logic outside its
module parts, which only ``make synth`` times, and the parts that have
settings but no layout yet. The sizes below come from an earlier
hierarchical synthesis of ``sae_top`` in the same flow, on the RTL before the
clock gates, and are rounded.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Parts laid out
     - Not laid out
   * - ``sae_encoder``
     - 176,000
     - ``sae_encoder_column`` (one of 32), ``sae_encoder_seq``,
       ``sae_encoder_hidden``
     - ``sae_encoder_out`` (9,500), the array's operand registers and flags
       and the encoder's own logic (1,000)
   * - ``sae_bypass``
     - 58,000
     - ``sae_zero_sup``, ``sae_sort8``, ``sae_top_merge``
     - input registers, result booking and payload selection (4,500)
   * - ``sae_weight_store``
     - 283,000
     - ``sae_weight_counters``, and the parts of the banks and the array port
       below
     - ``sae_weight_csr`` (24,000), ``sae_weight_maintenance`` (17,000), its
       own logic (900)
   * - ``sae_weight_bank`` (two in the store)
     - 91,000 each
     - ``sae_regfile`` at 16 words, in place of the 32 files of 10 words
       (2,200 each) and 8 files of 6 words (1,400 each)
     - the choice among the three writers (11,000)
   * - ``sae_weight_array_port``
     - 55,000
     - ``sae_secded_dec`` (one of 40, 500 each)
     - read tags, data registers and the write-back path (35,000)
   * - ``sae_deskew``
     - 50,000
     - none
     - all of it
   * - ``sae_calib``
     - 48,000
     - ``sae_csr_slave``
     - channel constants and lane pipelines (47,800)

The bypass is now covered except for a few thousand cells of its own logic,
and the encoder is covered except for its operand registers and own logic
now that ``sae_encoder_out`` is laid out. The
weight store is covered through its counters, and its slow-control child and
maintenance pipeline wait for their layouts. Most of the array port is its
own logic, though, and the files of a bank are represented only by a larger
file.

The deskew buffer and the calibration unit have no module part that carries
their bulk. The deskew buffer keeps its energies in 64 instances of
``sae_regfile`` at 8 words of 16 bits, which the default-size layout does not
represent, and its slot registers and read schedule are its own logic. The
calibration unit spends nearly all of its cells on the triplicated pedestal
and gain registers of the 64 channels and on the eight lane pipelines, and
only its slow-control port is a module. Covering either unit needs a split of
its RTL into modules (one lane of each, for example) or a whole layout on a
machine with more memory.

A unit of 60,000 cells needs about 18 GB in this flow, and the units of
300 to 8,000 cells above took 3 to 81 minutes each, most of it in the
detailed router, so a unit of 50,000 cells or more would hold most of the
shared machine for several hours.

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
as in the SECDED decoder, is held in layout to the period less both budgets.
That is tighter than what ``make synth`` checks at either port, because the
near side of the output contains the real far side of the input rather than
its full budget. A path that runs combinationally through
several units is otherwise only timed in ``make synth``, without wires. The
longest such path in the synthesized netlist runs from the encoder output
stage through requantization and the weight store's capture logic to the
read registers of the weight banks (48 cells deep). A layout of a part also
leaves out the wiring of its unit, such as the operand fan-out to the 32
encoder columns or the lists passed between the merge nodes of the bypass.

The port delays of a layout run assume that the neighbour's flops see the
same insertion delay as the reference flop. The real skew between two units
is only known once the block is laid out whole. Where the neighbour's clock
arrives earlier than the reference by more than the 50 ps minimum input
delay plus the capturing path, the block will need hold repair that the unit
runs do not show.
