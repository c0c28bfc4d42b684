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
the floorplan (``CORE_UTILIZATION``, ``PLACE_DENSITY``). Everything else, from
the synthesis frontend to the corners, comes from the shared configuration.

The layout run sets ``SAE_TIME_RESETS=1``, so reset recovery and removal are
timed from the start. ``make synth`` leaves them out because the reset nets
are still unbuffered in its netlist, but the flow buffers them after global
placement and the sign-off figures must include them.

Pass criteria
-------------

A unit passes when all of the following hold after the final report:

* every net is routed,
* the detailed router reports no DRC violation,
* no setup or hold slack is negative at the slow (WC) or the fast (BC) corner,
* the clock period is 2500 ps (400 MHz).

The port delays are those of ``syn/constraints.sdc``, with separate minimum
and maximum values on every input and output. The final timing uses the
parasitics that OpenRCX extracts from the routed layout.

``scripts/pnr_report.py`` reads the flow's own reports and fails on a missing
report, on a line it cannot parse and on any of the conditions above. It
reads ``6_report.json`` and ``5_2_route.json`` (metrics), ``5_route_drc.rpt``
(router violations, empty when clean), ``synth_stat.txt`` (cell count), the
elapsed time and peak memory line at the end of every stage log, and
``6_corner_slack.rpt``. The last one is written by
``syn/pnr/corner_slack.tcl`` at the end of the final report, because the
flow's metrics give only the worst slack over both corners.

Units
-----

The cut follows the module hierarchy. A unit must stay under about 40,000
cells, so the large units are either laid out through one representative
part (one column of the encoder array, one lane of the link receiver) or not
at all yet. ``make synth`` gives the synthesized size of every unit of
``sae_top``. The whole block is about 709,000 cells, and the weight store
(283,000) and the encoder (164,000) are most of it.

.. list-table::
   :header-rows: 1

   * - Settings
     - Top
     - Part of
     - State
   * - ``link_lane``
     - ``sae_link_lane``
     - link receiver, one of eight lanes
     - laid out
   * - ``encoder_column``
     - ``sae_encoder_column``
     - encoder array, one of 32 columns
     - laid out
   * - ``trigger``
     - ``sae_trigger``
     - whole unit
     - failed, see below
   * - ``quant``
     - ``sae_quant``
     - whole unit
     - failed, see below
   * - ``axil_decoder``
     - ``sae_axil_decoder``
     - whole unit, with its two queues
     - laid out
   * - ``timing``
     - ``sae_timing``
     - whole unit
     - not run yet
   * - ``link_align``
     - ``sae_link_align``
     - link receiver
     - not run yet
   * - ``link_rx``
     - ``sae_link_rx``
     - whole unit (34,000 cells)
     - not run yet

Results
-------

All figures below were measured by ``make pnr`` with three threads
(``PNR_CORES=3``) on a shared machine, so the run times are only a guide.
Slack is in picoseconds, area in square micrometres. Cells are the
synthesized count, and utilization is the cell area over the core area after
placement and timing repair.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Util.
     - WC setup WNS
     - WC setup TNS
     - BC hold
     - WC hold
     - BC setup
     - DRC
     - Run time
     - Peak memory
     - Result
   * - ``link_lane``
     - 1,919
     - 318
     - 51.4 %
     - +1169.6
     - 0.0
     - +24.7
     - +3.9
     - +1359.7
     - 0
     - 8 min
     - 1.7 GB
     - pass
   * - ``encoder_column``
     - 5,620
     - 646
     - 45.7 %
     - +496.5
     - 0.0
     - +16.5
     - +0.2
     - +686.7
     - 0
     - 19 min
     - 2.5 GB
     - pass
   * - ``axil_decoder``
     - 6,325
     - 1,136
     - 51.2 %
     - +1062.3
     - 0.0
     - +21.3
     - +16.7
     - +1357.3
     - 0
     - 33 min
     - 3.8 GB
     - pass
Every net of the three passing units is routed. The worst hold slack is at the
slow corner, not the fast one, because the 50 ps minimum input delay is
measured from the ideal clock edge while the capturing flops see the full
insertion delay of the clock tree.

Two units failed on their first attempt:

* ``trigger`` (7,842 cells) was placed and its clock tree built with a setup
  slack of +775.6 ps and hold repaired to +0.2 ps, but the detailed router
  was stopped by the kernel's out-of-memory killer after 26 minutes, at
  3.1 GB, while the shared machine had no memory left. It has no final
  figures and must be run again.
* ``quant`` (4,104 cells) stopped in clock tree synthesis, because hold
  repair reached the flow's buffer limit. Before repair 622 endpoints had
  negative hold slack (worst -183 ps), and after 1,071 hold buffers the worst
  was still -106 ps. The failing endpoints are flops behind the unit's clock
  gates that load input ports directly, for example ``byp_energy``, which
  loads ``energy_beat.energy`` on the gated ``byp_clk``. The input minimum
  delay of 50 ps does not cover the insertion delay of the gated clock tree.
  In the full block the driving flops sit on the same tree and the path is
  not a real hold problem, so we need a minimum input delay for unit layout
  that includes the clock insertion delay, rather than hundreds of hold
  buffers.

Units not laid out
------------------

These units are past the 40,000-cell limit and cannot be laid out whole with
this flow. The unit sizes are those of ``make synth``. The sizes of the parts
come from an earlier hierarchical synthesis of ``sae_top`` in the same flow
and are rounded.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Parts that fit
   * - ``sae_weight_store``
     - 283,000
     - ``sae_weight_csr`` (24,000), ``sae_weight_maintenance`` (17,000), ``sae_weight_counters`` (2,300)
   * - ``sae_weight_bank`` (two in the store)
     - 91,000 each
     - none, a bank is 40 register files of 72-bit words
   * - ``sae_weight_array_port``
     - 55,000
     - none as modules, most of it is the SECDED decoders
   * - ``sae_encoder`` (array)
     - 176,000
     - ``sae_encoder_column`` (laid out), ``sae_encoder_out`` (9,500), ``sae_encoder_hidden`` (2,900)
   * - ``sae_bypass``
     - 58,000
     - ``sae_sort8`` (7,100), ``sae_top_merge`` (13,800 each), ``sae_zero_sup`` (5,300)
   * - ``sae_deskew``
     - 50,000
     - none
   * - ``sae_calib``
     - 48,000
     - none

The units that fit but have not been run yet are ``sae_link_rx`` (34,000
cells), ``sae_requant`` (33,000), ``sae_formatter`` (28,000),
``sae_clock_ctrl`` (8,900) and ``sae_timing`` (4,000), and the weight store
parts listed above. A run of 15,000 to 35,000 cells takes one to two hours on
three threads.

A unit takes its build configuration as one struct parameter, and the flow
passes only plain top-level parameters, so a unit cannot be laid out at a
reduced build (for example 32 channels) as it stands. That needs a top that
takes the channel and latent counts as plain parameters, as ``sae_top`` does.

Limits of a unit-by-unit layout
-------------------------------

Each unit is timed against the port budgets of ``syn/constraints.sdc``
(500 ps on each side of a port), not against its real neighbours. A path
that runs combinationally through several units is therefore only timed in
``make synth``, without wires. The longest such path in the synthesized
netlist runs from the encoder output stage through requantization and the
weight store's capture logic to the read registers of the weight banks
(48 cells deep). A layout
of a representative part (one lane, one column) also leaves out the wiring of
the whole unit, such as the operand fan-out to the 32 columns.
