Sigtuna-AE layout
=================

The whole block comes to about 200,000 standard cells on ASAP7, which is far
more than the OpenROAD flow scripts take in one piece on our machines. We
therefore lay it out unit by unit. Each unit is one RTL module, synthesized
and placed and routed on its own as the top, from the same ``syn/config.mk``
and ``syn/constraints.sdc`` that ``make synth`` uses. A unit is elaborated with
its default parameters, which give the default 64-channel, 16-value build.

Running the flow
----------------

``make pnr`` lays out every unit that has a settings file in ``syn/pnr/``, one
after the other, and then prints the summary of ``scripts/pnr_report.py``.
A subset is chosen with ``PNR_UNITS``, for example::

   make pnr PNR_UNITS="link_lane"

The flow runs on two threads unless ``PNR_CORES`` says otherwise, and its work
folder is ``build/pnr/<unit>`` unless ``PNR_WORK`` names another one. Each
unit starts from an empty work folder. ``FLOW_HOME`` must point at the
``flow`` folder of OpenROAD-flow-scripts.

A unit settings file includes ``syn/config.mk`` and then sets only the top
module (``DESIGN_NAME``), the short name of the run (``DESIGN_NICKNAME``) and
the floorplan (``CORE_UTILIZATION``, ``PLACE_DENSITY``). Everything else, from
the synthesis frontend to the corners, comes from the shared configuration.

The layout run sets ``SAE_TIME_RESETS=1``, so reset recovery and removal are
timed from the start. ``make synth`` leaves them out because the reset nets
are still unbuffered in the netlist, but the flow buffers them after global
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
reads ``logs/.../6_report.json`` and ``5_2_route.json`` (metrics),
``reports/.../5_route_drc.rpt`` (router violations, empty when clean),
``synth_stat.txt`` (cell count), the elapsed time and peak memory line at the
end of every stage log, and ``6_corner_slack.rpt``. The last one is written by
``syn/pnr/corner_slack.tcl`` at the end of the final report, because the
flow's metrics give only the worst slack over both corners.
