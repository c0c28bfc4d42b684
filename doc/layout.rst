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
``flow`` folder of OpenROAD-flow-scripts. Run one layout at a time, because a
unit of 26,000 cells (``link_rx``) already peaks at 10.1 GB.

A unit settings file includes ``syn/config.mk`` and then sets only the top
module (``DESIGN_NAME``), the short name of the run (``DESIGN_NICKNAME``) and
the floorplan (``CORE_UTILIZATION``, ``PLACE_DENSITY``, and the pin spacing
``PLACE_PINS_ARGS`` where a unit has many ports). A unit whose ports need
more edge than its cells give it (``weight_csr`` with 3,119 ports and
``weight_maintenance`` with 6,032) sets ``DIE_AREA`` and ``CORE_AREA``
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
whose tree is about 250 ps deep at WC and 150 ps at BC. In ``make pnr`` on
the ``quant`` RTL of 22c6af7, measured from the ideal edge, 622 endpoints failed hold after clock tree synthesis (worst
-183 ps at WC, -91 ps at BC), and hold repair gave up after 1,071 buffers.
Measured from the reference flop (215 ps at WC, 117 ps at BC), the same path
has +32 ps at WC and +26 ps at BC before any repair, and the flow found no
hold violation to repair.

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
contains. The calibration unit (39,617 cells in ``make synth`` on f8f9593)
and the deskew buffer (48,323) have no module part that carries their bulk,
so each is laid out whole as the only job on the machine. Where a part is repeated we lay out one copy, for example one of
the 32 encoder columns or one of the three merge nodes of the bypass.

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
codeword inputs to the outputs are timed. With the budget table the inputs
keep 500 ps and the outputs are listed with 1,090 ps to 1,170 ps, so the
decoder gets 830 ps (to ``err_double``) to 910 ps (to ``err_single``) of the
period. With these budgets ``make pnr PNR_UNITS=secded_dec`` on 293a0e4 met
setup at WC with 70.4 ps of slack, on the path from ``code[59]`` to
``err_double`` (760 ps in the decoder).

.. list-table::
   :header-rows: 1

   * - Settings
     - Top
     - Part of
   * - ``calib``
     - ``sae_calib``
     - whole unit, laid out alone
   * - ``deskew``
     - ``sae_deskew``
     - whole unit, laid out alone
   * - ``csr_slave``
     - ``sae_csr_slave``
     - calibration, its slow-control port
   * - ``secded_dec``
     - ``sae_secded_dec``
     - weight array port, one of 40 decoders
   * - ``encoder_seq``
     - ``sae_encoder_seq``
     - encoder
   * - ``link_lane``
     - ``sae_link_lane``
     - link receiver, one of eight lanes
   * - ``weight_counters``
     - ``sae_weight_counters``
     - weight store
   * - ``encoder_hidden``
     - ``sae_encoder_hidden``
     - encoder
   * - ``regfile``
     - ``sae_regfile``
     - weight bank, at 16 words instead of 10 or 6
   * - ``quant``
     - ``sae_quant``
     - whole unit
   * - ``link_align``
     - ``sae_link_align``
     - link receiver
   * - ``timing``
     - ``sae_timing``
     - whole unit
   * - ``axil_decoder``
     - ``sae_axil_decoder``
     - whole unit, with its two queues
   * - ``zero_sup``
     - ``sae_zero_sup``
     - bypass
   * - ``encoder_column``
     - ``sae_encoder_column``
     - encoder array, one of 32 columns
   * - ``clock_ctrl``
     - ``sae_clock_ctrl``
     - whole unit
   * - ``sort8``
     - ``sae_sort8``
     - bypass
   * - ``trigger``
     - ``sae_trigger``
     - whole unit
   * - ``encoder_out``
     - ``sae_encoder_out``
     - encoder
   * - ``top_merge``
     - ``sae_top_merge``
     - bypass, one of three merge nodes
   * - ``weight_maintenance``
     - ``sae_weight_maintenance``
     - weight store
   * - ``weight_csr``
     - ``sae_weight_csr``
     - weight store
   * - ``link_rx``
     - ``sae_link_rx``
     - whole unit
   * - ``formatter``
     - ``sae_formatter``
     - whole unit
   * - ``requant``
     - ``sae_requant``
     - whole unit

Results
-------

The table gives the latest ``make pnr`` run of every laid-out unit. Slack is
in picoseconds, area in square micrometres and peak memory in GB. Cells are
the synthesized count, and utilization is the cell area over the core area
after placement and timing repair. The commit is that of the RTL and the
settings in the run, and the last column says whether the logic of the
module or of a module inside it has changed in ``rtl/`` since that commit.
The Verible formatting of f8f9593 is not counted, because the Yosys
elaboration of every build is the same before and after it once source
positions are left out. The runs on da49e98 and later use the current
``syn/budgets.tcl``, which gives paths straight through a unit their own
share and counts the calibration unit and the deskew buffer among the
laid-out units. The runs on e8ca857 used the table before these two joined,
whose entries for ``timing`` and ``requant`` are the same as now except the
``wr_rsp_ready`` input of ``timing``, which had 1,140 ps outside then and has
1,130 ps now, so those runs were held to the stricter budget. The runs on
b25b4a7 used the earlier table derived from the same
netlist of db05a1e, and ``encoder_out`` used that of 9e267c1. Every other run
had 500 ps on every port. Figures that the run did not record are left empty.

.. list-table:: Latest ``make pnr`` run of each unit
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
     - Unrouted
     - Peak memory
     - Result
     - Commit
     - RTL changed since
   * - ``csr_slave``
     - 485
     - 91
     - 52.0 %
     - +16.8
     - +75.5
     - +42.0
     - +45.7
     - 0
     - 0
     - 1.5
     - pass
     - ``5e6a87e``
     - no
   * - ``secded_dec``
     - 523
     - 76
     - 53.3 %
     - +153.6
     - +562.0
     - +139.4
     - +93.7
     - 0
     - 0
     - 1.2
     - pass
     - ``b25b4a7``
     - no
   * - ``encoder_seq``
     - 1,464
     - 290
     - 58.5 %
     - 0.0 (1)
     - 0.0
     - +34.3
     - +37.4
     - 0
     - 0
     - 2.0
     - pass
     - ``b25b4a7``
     - no
   * - ``link_lane``
     - 1,791
     - 308
     - 51.7 %
     - +483.2
     - +664.1
     - +36.9
     - +39.0
     - 0
     - 0
     - 2.4
     - pass
     - ``301a018``
     - no
   * - ``weight_counters``
     - 1,761
     - 336
     - 52.1 %
     - 0.0 (1)
     - 0.0
     - +48.3
     - +44.9
     - 0
     - 0
     - 2.4
     - pass
     - ``5467155``
     - no
   * - ``encoder_hidden``
     - 3,286
     - 549
     - 48.8 %
     - 0.0 (1)
     - 0.0
     - +64.6
     - +37.3
     - 0
     - 0
     - 3.1
     - pass
     - ``5467155``
     - no
   * - ``regfile``
     - 3,186
     - 700
     - 48.7 %
     - 0.0 (1)
     - 0.0
     - +48.8
     - +49.7
     - 0
     - 0
     - 3.4
     - pass
     - ``ca24303``
     - no
   * - ``quant``
     - 4,398
     - 786
     - 53.2 %
     - 0.0 (1)
     - 0.0
     - +45.0
     - +29.7
     - 0
     - 0
     - 3.6
     - pass
     - ``4c897c4``
     - no
   * - ``link_align``
     - 4,041
     - 659
     - 50.2 %
     - 0.0 (1)
     - +48.6
     - +46.9
     - +50.7
     - 0
     - 0
     - 4.3
     - pass
     - ``2a2f034``
     - no
   * - ``timing``
     - 4,160
     - 690
     - 50.2 %
     - 0.0 (1)
     - 0.0
     - +40.6
     - +42.2
     - 0
     - 0
     - 2.9
     - pass
     - ``e8ca857``
     - no
   * - ``axil_decoder``
     - 5,377
     - 1,083
     - 53.6 %
     - +340.8
     - +562.0
     - +38.0
     - +37.2
     - 0
     - 0
     - 2.6
     - pass
     - ``632dbf9``
     - no
   * - ``zero_sup``
     - 5,441
     - 817
     - 48.9 %
     - +1378.8
     - +1684.7
     - +31.5
     - +39.3
     - 0
     - 0
     - 3.4
     - pass
     - ``7d7dc27``
     - no
   * - ``encoder_column``
     - 5,815
     - 661
     - 45.9 %
     - +117.1
     - +170.0
     - +53.9
     - +48.1
     - 0
     - 0
     - 2.8
     - pass
     - ``b25b4a7``
     - no
   * - ``clock_ctrl``
     - 6,937
     - 1,282
     - 50.7 %
     - +242.2
     - +514.8
     - +48.3
     - +38.6
     - 0
     - 0
     - 3.6
     - pass
     - ``6fd05bf``
     - yes
   * - ``sort8``
     - 6,977
     - 1,036
     - 46.7 %
     - +1083.4
     - +1525.3
     - +41.7
     - +40.7
     - 0
     - 0
     - 2.8
     - pass
     - ``7d7dc27``
     - yes
   * - ``trigger``
     - 7,398
     - 1,146
     - 48.9 %
     - +176.0
     - +494.4
     - +46.1
     - +38.2
     - 0
     - 0
     - 3.4
     - pass
     - ``ced70a5``
     - yes
   * - ``encoder_out``
     - 8,471
     -
     - 49.5 %
     - +180.8
     - +406.9
     -
     - +41.0
     - 0
     -
     - 3.7
     - pass
     - ``288bd03``
     - no
   * - ``top_merge``
     - 13,907
     - 1,930
     - 46.3 %
     - +963.0
     - +1478.8
     - +36.5
     - +39.1
     - 0
     - 0
     - 4.6
     - pass
     - ``83199f4``
     - yes
   * - ``link_rx``
     - 26,186
     - 4,921
     - 51.2 %
     - +213.2
     - +477.8
     - +26.8
     - +27.5
     - 0
     - 0
     - 10.1
     - pass
     - ``632dbf9``
     - yes
   * - ``requant``
     - 33,372
     - 4,158
     - 46.7 %
     - 0.0 (1)
     - +112.5
     - +24.5
     - +33.1
     - 0
     - 0
     - 9.8
     - pass
     - ``e8ca857``
     - no

(1) The worst setup slack of ``timing`` and ``encoder_seq`` is at the enable
latches of a clock gate, which borrow time from the gating check. In
``encoder_seq`` the gating check after the latch of ``u_flags`` keeps
+84.1 ps. In ``timing`` the latches of the ``u_events`` clock gate borrow,
and the gating check after them keeps +305.2 ps at WC. The worst path to a
flop keeps +346.2 ps, and the path straight through the register child from
``wr_rsp_ready`` to ``wr_req_ready``, which failed by 56.0 ps with the
earlier table, keeps +336.8 ps. In ``requant`` the operand gate latches of
the lanes borrow, the gating checks keep +409.3 ps and the flops +374.5 ps,
and the path straight through from ``acc_beat`` to ``bias_rd`` keeps
+124.9 ps. In ``weight_counters`` the enable latches of the correction
counters' gates borrow, and the flops keep +321.6 ps and the gating checks
+367.0 ps. In ``encoder_hidden`` the latches of the read gate borrow, and the
flops keep +741.1 ps, the outputs +554.0 ps and the gating checks +779.3 ps.
In ``regfile`` the latches of the read-data gate borrow, the gating checks
keep +429.6 ps and the outputs +470.2 ps, and the read-data flops keep only
+21.3 ps on the path from ``rd_en``, which now has 1,800 ps outside the
unit. In ``link_align`` the latches of the result gate borrow, and the
flops keep +433.0 ps, the outputs +318.9 ps and the gating checks +777.7 ps. These figures were read from the final database with
``report_checks``, since the corner report gives only the worst slack.

Three runs of ``quant`` on ca24303, 2a2f034 and f15bd31 (the same RTL and
settings) gave no sign-off figures. The first two crashed in OpenROAD's timing engine at the
end of clock tree synthesis (in ``sta::CheckCrpr::findCrpr`` under the latch
borrowing of a clock-gate latch, signal 6 and then 11). The third repeated
that stage on one thread, routed with 0 DRC violations (global routing gave
0.0 ps setup, a borrowing latch, and +34.4 ps hold with estimated
parasitics), and then crashed in the final report on an assertion in the
timing graph, on several threads and again on one. ``quant`` therefore
runs without CRPR, like ``calib`` (``no_crpr.tcl``). A first run on 4c897c4
that also left out the clock latency balancer stopped in hold repair after
clock tree synthesis (1,191 buffers, worst -181 ps at the bypass register),
because the gated tree of that register was then about 200 ps deeper than the
ungated flop that the port delays are measured from. The second run kept the
balancer and passed in 23 minutes on two threads. It used the budget table of
f8f9593's netlist, and its entries have not been compared with those of the
table derived from 6262199.

The first run of ``timing`` with this table stopped in global routing, where
OpenROAD aborted on an assertion in the multi-threaded timing search (a
fault of the tool), and the run repeated on the same settings passed.

``requant`` took 100 minutes on 5 threads, 66 of them in detailed
routing. ``weight_maintenance``, ``weight_csr``, ``formatter``, ``calib`` and
``deskew`` have settings files but no completed layout. The run of
``weight_csr`` on e8ca857 reached detailed routing after 32 minutes, ended its
first pass with 9,117 violations (4,908 of them M2 end-of-line keep-outs) at
12.8 GB, and had come down to 5,235 in the second pass when it was stopped
with its session, 72 minutes after its start. In the synthesis of
f8f9593 the formatter came to 26,968 cells, and its two attempts stopped as
described above.

Units laid out by their parts
-----------------------------

These units are too large to be laid out whole with this flow, so they are
covered by the layouts of their parts. What is left is the unit's own logic outside its
module parts, which only ``make synth`` times, and the parts that have
settings but no layout yet.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parts laid out
     - Not laid out
   * - ``sae_encoder``
     - ``sae_encoder_column`` (one of 32), ``sae_encoder_seq``,
       ``sae_encoder_hidden``, ``sae_encoder_out``
     - the array's operand registers and flags, and the encoder's own logic
   * - ``sae_bypass``
     - ``sae_zero_sup``, ``sae_sort8``, ``sae_top_merge``
     - input registers, result booking and payload selection
   * - ``sae_weight_store``
     - ``sae_weight_counters``, and the parts of the banks and the array port
       below
     - ``sae_weight_csr``, ``sae_weight_maintenance`` and its own logic
   * - ``sae_weight_bank`` (two in the store)
     - ``sae_regfile`` at 16 words, in place of the 32 files of 10 words and
       8 files of 6 words
     - the choice among the three writers
   * - ``sae_weight_array_port``
     - ``sae_secded_dec`` (one of 40)
     - read tags, data registers and the write-back path, most of the unit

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
arrives earlier than the reference by more than the 50 ps minimum input
delay plus the capturing path, the block will need hold repair that the unit
runs do not show.
