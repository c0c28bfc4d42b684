Sigtuna-AE implementation
=========================

Sigtuna-AE is synthesized to the ASAP7 predictive PDK with the stock
OpenROAD flow scripts and timed with OpenSTA. ``make synth`` builds the
default configuration (64 channels, 16-value latent, top ``sae_top``), times
it at the slow and fast corners and checks that synthesis kept every redundant
copy. It runs outside ``make ci`` and needs ``FLOW_HOME`` to point to the flow
scripts.

Synthesis and timing
--------------------

Flow
~~~~

The flow reads the RTL through the slang frontend, from the same file lists as
simulation, and maps it to the RVT cells of the slow corner. Synthesis is
hierarchical. Every unit below ``sae_top`` stays a module of its own. The
flow's threshold of 1,000 gate equivalents should keep larger modules as well,
but in the synthesis of 83199f4 every module below the units was flattened
into its unit, the laid-out parts included. The netlist is
copied to ``build/synth/sae_top.v``, where the gate-level and power runs read
it.

OpenSTA then times the netlist in one session per corner:

.. list-table::
   :header-rows: 1

   * - Corner
     - Libraries
     - Reports
   * - WC
     - SS, 0.63 V, 100 C
     - setup (``setup_wc.rpt``), hold, constraint checks (``checks.rpt``),
       unit port budgets (``units.rpt``)
   * - BC
     - FF, 0.77 V, 25 C
     - hold (``hold_bc.rpt``), setup

The two corners are not loaded into one session because the platform's FF and
SS libraries disagree on the arcs of the XOR and XNOR cells, and OpenSTA would
then time those cells at the fast corner with slow-corner arcs.

Last, ``scripts/synth_report.py`` reads the reports and the netlist. It fails
on a missing report or section, a report line it cannot parse, an unconstrained
register data pin or output, negative setup slack at WC, a redundant copy
that synthesis merged or removed, or a laid-out unit whose neighbours take
more of the period than its layout allows (see `Unit port budgets`_). It
prints cells, area and flops per unit and the worst paths into
``build/synth/summary.md``.

Keeping the redundant copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Yosys merges flops and latches that see the same inputs. The RTL marks the
copies in ``sae_tmr_reg``, ``sae_reset_sync`` and ``sae_clock_gate`` with
``(* keep *)``, but the slang frontend attaches the attribute to the wire only.
In a small test design, the three reset synchronizers, the three copies of a
register and the three enable latches of a clock gate each came out of the
flow as one cell. ``syn/keep.tcl`` runs right after the design is read and
moves the attribute from each kept wire onto the cell that drives it. It then
drops the wire attribute, because a kept wire also keeps an unused inverter
behind every flop that has only an inverted output.

The report compares the netlist with a plain Yosys elaboration of the RTL,
which gives the instances and their widths:

.. list-table::
   :header-rows: 1

   * - Structure
     - Required in the netlist
   * - ``sae_tmr_reg``
     - three flops for every bit of every instance
   * - ``sae_reset_sync``
     - two flops in each of the three instances
   * - ``sae_clock_gate``
     - three enable latches in every instance, and no other latch
   * - Weight store
     - 52,992 storage flops (two banks of 368 codewords of 72 bits)

The report walks the netlist down through every kept module and joins the
instance names with dots, as ``flatten`` does. A copy therefore has the same
name whether the register file or unit around it is kept or flattened, which
held for every flop and latch of the formatter in the runs described under
`Unit port budgets`_.

Constraints
~~~~~~~~~~~

``syn/constraints.sdc`` is also the layout flow's SDC, with ``sae_top`` or a
single unit as top, so every port command accepts a design without that port.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 2,500 ps
     - 400 MHz core clock
   * - Input delay, every input but ``clk``
     - max 500 ps, min 50 ps
     - the neighbouring logic gets a fifth of the period, and its flops have
       at least 50 ps of contamination delay
   * - Output delay, every output
     - max 500 ps, min 0 ps
     - as for the inputs
   * - Input drive, output load
     - ``BUFx2``, 2 fF
     - a small on-chip neighbour
   * - Clock gating check
     - setup 0 ps, hold 0 ps
     - the voted enable of each ``sae_clock_gate`` must settle before the
       rising edge and hold until the falling edge

OpenSTA infers the gating check at the AND of every ``sae_clock_gate`` and
times the enable latches with time borrowing. A latch that borrows shows zero
slack at its D pin, and the borrowed time reappears at the gating check, so the
reports list flops, latches, outputs and gating checks apart.

The SDC has two exceptions:

- A false path from the enable latches to register clock pins. The voted
  enable reaches the gated flops only through the AND, as their clock. The
  gating check at the AND input already times it, and the rest is a clock
  path, which would otherwise stay unconstrained.
- Before placement the reset is held inactive (``set_case_analysis`` on the
  reset ports and the synchronizer outputs). Each synchronized reset drives
  thousands of pins from one flop until the layout flow buffers it, and its
  transition of several nanoseconds spills into every gate that also uses the
  reset as data. Without this, the synthesized netlist showed a worst setup
  slack of -155 ns. The layout flow sets ``SAE_TIME_RESETS=1`` after
  buffering, and the reset paths and recovery and removal checks are then
  timed as well.

Unit port budgets
~~~~~~~~~~~~~~~~~

Each unit layout (see the layout document) is timed with the port delays of
``syn/constraints.sdc``. Its inputs arrive 500 ps after the clock edge, and
its outputs must be ready 500 ps before the next one. A layout signs off its
unit only under these budgets, so the layouts add up to a timed block only if
the logic around every unit keeps to them. Only the whole netlist shows
whether it does, and ``make synth`` therefore splits the paths at every port
of every laid-out unit and measures both sides.

The laid-out units are the modules named by ``DESIGN_NAME`` in
``syn/pnr/*.mk``, the parts of the large units included. Every instance of
them in ``sae_top`` is checked, 255 in the default build. Among them are the
32 encoder columns, 148 register files (80 in the weight store, 64 in the
deskew buffer and 4 in the formatter), the 42 SECDED decoders of the array
port and the eight link lanes.

A unit has ports in the netlist only if synthesis keeps it as a module.
``syn/keep.tcl`` sets ``keep_hierarchy`` on two groups of modules:

- the units, the modules one level below the top, so that the summary can
  count cells per unit
- every module whose definition is named by a ``DESIGN_NAME`` in
  ``syn/pnr/*.mk``, wherever it sits in the hierarchy

The script reads the names from the ``syn/pnr`` folder next to itself, so a
new layout configuration is kept without a change to the script. The slang
frontend gives every instance a module of its own, named after the
definition and its first instance (``sae_regfile$sae_top.u_formatter.u_enc_buf``),
and adds no attribute with the definition name. We therefore take the name up
to the first dollar sign. In the default build this matched the file name in
the ``src`` attribute for all 2,835 modules. The same script also runs in
the layout flow of each unit, where it keeps the laid-out parts inside that
unit as well.

With ``SYNTH_HIERARCHICAL=1`` the flow then runs its own rule, which adds
``keep_hierarchy`` to every module estimated above 1,000 gate equivalents
(``SYNTH_MINIMUM_KEEP_SIZE`` of the platform) and flattens the rest. That
rule only adds the attribute and ``flatten`` skips kept modules, so the small
parts, such as the SECDED decoders, stay as well. The following was run on
the hierarchy of the synthesis (not on a full ``make synth``):

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Yosys on the default build: ``read_slang`` with the flow's options
       (``--keep-hierarchy`` included), ``hierarchy``, ``syn/keep.tcl`` with
       ``DESIGN_NAME=sae_top``, then ``flatten``
     - 260 modules kept (the 13 units and the 255 instances, eight of them
       both). After ``flatten`` all 255 instances are left, each at the same
       path as in ``elab.il``.
   * - The same, with the flow's ``synth -run :fine`` and the 1,000-gate rule
       before ``flatten``
     - The rule added no module on the whole design and removed none, so the
       same 260 modules are kept and all 255 instances are left after
       ``flatten``. This took 9 minutes and 0.36 GB. With the earlier
       ``syn/keep.tcl`` the same run kept only the 13 units and left 8 of the
       255 instances, as in the netlist of 83199f4.
   * - The flow's hierarchical steps on ``sae_formatter``, ``sae_bypass`` and
       ``sae_link_rx`` as top, mapped to the RVT SS cells with the default ABC
       script, then ``syn/sta.tcl`` at WC
     - The 1,000-gate rule dropped no kept module. ``synth_report.py`` found
       the same flop and latch names as in a fully flattened netlist of the
       formatter, and every triplicated register and clock-gate latch of the
       three units. ``units.rpt`` named every laid-out instance by the path of
       the elaboration, nested ones included (``u_regs/u_csr_slave``).

A full synthesis has not yet run with this ``syn/keep.tcl``. A kept boundary
stops constant propagation and the removal of unused logic between a part
and its unit, so the cell count is likely to rise. In two more runs of the
formatter alone without the 1,000-gate rule, it had 30,308 cells with its
four register files kept and 24,778 with them flattened.

``syn/unit_budget.tcl`` runs at the end of the WC session and writes two times
for every port bit into ``units.rpt``:

.. list-table::
   :header-rows: 1

   * - Time
     - Measured as
     - Limit
   * - Before the port
     - the latest arrival at the driver of the port's net
     - 500 ps at an input
   * - After the port
     - the period less the earliest required time at the loads on the far
       side of the port, which includes their setup time
     - 500 ps at an output

Both are the worst over all paths through the bit, so the two sides may come
from different paths. The time before an output and the time after an input
are spent inside the unit and are left to its own layout. The summary prints
the largest of each per module, and for every bus over budget it lists the
worst bit with the path through it. That path is found by walking back from
the port along the latest arrivals and forward along the smallest slacks.

Note that a port over budget is not a failing path in the block. The path may
still have slack in ``make synth``, but no layout covers it, because the unit
on one side was signed off with less logic outside than the block puts there.

A few ports are treated apart:

- An input driven straight from an input of ``sae_top`` is not checked,
  because the unit layout sees the same input delay and driving cell.
- ``clk`` and the ports without a timed path (tie-offs, unused outputs) are
  listed but not checked.
- A path into a clock-gate enable latch is timed through the open latch to
  the gating check at the rising edge. OpenSTA would end it at the latch,
  at the falling edge when the data comes early and at zero slack when the
  latch borrows. We give each latch D pin a ``set_max_delay`` equal to the
  required time at its Q less the D-to-Q delay, rounded down to the
  picosecond, and turn borrowing off. This runs after the other WC reports,
  which keep the borrowing view.
- A laid-out module that synthesis flattened into its parent has no ports in
  the netlist. The check fails for each such instance, since its budgets
  cannot be measured.

The report fails on a missing or truncated ``units.rpt``, a line it cannot
parse, a module list that differs from ``syn/pnr``, an instance of the
elaboration that is not in the netlist, and every port over budget. Like the
rest of ``make synth``, the times assume an ideal clock and no wires.

The check can be run on an existing netlist without a new synthesis. From the
repository root, with ``build/synth/libs.sh``, ``sae_top.v`` and ``elab.il``
from an earlier ``make synth`` (the Makefile's own steps)::

   . build/synth/libs.sh
   SAE_CORNER=WC SAE_LIBS="$WC_LIB_FILES" SAE_NETLIST=build/synth/sae_top.v \
     SAE_TOP=sae_top SAE_SDC=syn/constraints.sdc SAE_REPORTS=build/synth \
     sta -no_init -exit syn/sta.tcl > build/synth/sta_WC.log 2>&1
   python3 scripts/synth_report.py --reports build/synth \
     --netlist build/synth/sae_top.v --elab build/synth/elab.il --top sae_top \
     --liberty $WC_LIB_FILES

The summary then also fails on the missing BC reports unless the BC session
is run as well (``SAE_CORNER=BC`` and ``$BC_LIB_FILES``).

The timing step of the check has run once on the netlist of the design, the
synthesis of 83199f4, with ``syn/sta.tcl`` at WC on its own (the report script
was not run on it). The design that the flow keeps after flattening has 14
modules, ``sae_top`` and its 13 units, so every part is flattened into its
unit and the netlist holds only 8 of the 255 instances that ``syn/pnr``
names. The check therefore fails on the other 247 instances. Of the 4,273
port bits of the eight that remain, 786 use more than the 500 ps budget on
the far side:

.. list-table:: Ports over budget on 83199f4 (``make synth`` timing step)
   :header-rows: 1

   * - Unit
     - Port bits over budget
     - Largest time on the far side (ps)
   * - ``requant``
     - 281
     - 1,278
   * - ``quant``
     - 209
     - 1,343
   * - ``link_rx``
     - 127
     - 1,504
   * - ``axil_decoder``
     - 121
     - 906
   * - ``clock_ctrl``
     - 23
     - 1,380
   * - ``timing``
     - 19
     - 1,067
   * - ``trigger``
     - 6
     - 802
   * - ``formatter``
     - 0
     -

The worst path of each of the 33 buses over budget ends at a clock-gate latch
or a triplicated register of the neighbouring unit, for example the
layer-two serializer of the encoder through ``bias_rd`` of ``requant`` into the
array port's read-tag gate. The unit layouts are therefore not yet a sound
split of the top. The ports of the parts will be measured by the first
``make synth`` with the new ``syn/keep.tcl``.

Results
~~~~~~~

These figures come from ``make synth`` at the default build on commit
4bf744d, which has the clock gates, the registers written in every cycle
built without a gate, ``sae_gated_reg`` and the STATUS change at a bank
swap. Every netlist check passed. Timing uses ideal clocks and no wire load,
so it says nothing yet about clock skew or routing.

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
   * - Cells
     - 686,472
   * - Area
     - 103,158 um2
   * - Flops, latches
     - 123,191 flops, 5,961 latches (all in clock gates)
   * - Worst setup slack at WC
     - +232.2 ps to flops, 0 ps to latches (met by borrowing), +200.3 ps at
       the gating checks, +1,648.2 ps to outputs
   * - Worst hold slack
     - +32.3 ps at BC, +35.3 ps at WC
   * - Worst setup slack at BC
     - +187.8 ps
   * - Unconstrained data pins or outputs
     - none
   * - Redundant copies found
     - all 20,709 register copies (375 ``sae_tmr_reg``, 6,903 bits), 3 x 2
       synchronizer flops, 52,992 weight-store flops
   * - Clock-gate latches found
     - 3 latches in each of the 1,987 ``sae_clock_gate`` instances
   * - Run time
     - 99 minutes (5,933 s) on a machine shared with four layouts and a CI
       run, most of it in ABC

The worst paths start at the layer-two serializer of the encoder
(``u_encoder/u_out.u_l2_serial``). One reaches the enable latches of the
clock gate of the array port's read tag
(``u_weight_store/u_array_port.u_read_tag``) in 44 cells, through the
requantization unit's bias read. That latch borrows 957.5 ps, and the gating
check behind it is left with +200.3 ps, the smallest setup margin in the
design. The other ends at the read registers of the weight banks, 48 cells
deep, with +232.2 ps. Both paths cross three units, so only ``make synth``
times them, and they are the first to watch once wires and the clock tree
are added.

The earlier run on b7dccd1 failed the latch check, because 29 clock gates of
registers written in every cycle came out of synthesis without their
latches. Those registers are now built without a gate.

.. list-table:: Cells, area, flops and latches per unit (``make synth``, 4bf744d)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - Latches
   * - top level and reset synchronizers
     - 15
     - 3
     - 6
     - 0
   * - ``u_axil_decoder``
     - 5,190
     - 899
     - 1,290
     - 42
   * - ``u_bypass``
     - 49,833
     - 6,953
     - 8,162
     - 18
   * - ``u_calib``
     - 39,467
     - 5,884
     - 6,772
     - 483
   * - ``u_clock_ctrl``
     - 6,511
     - 1,107
     - 1,484
     - 57
   * - ``u_deskew``
     - 48,848
     - 8,158
     - 12,719
     - 1,995
   * - ``u_encoder``
     - 164,628
     - 19,764
     - 6,295
     - 168
   * - ``u_formatter``
     - 27,883
     - 5,201
     - 9,037
     - 132
   * - ``u_link_rx``
     - 24,539
     - 4,196
     - 5,592
     - 132
   * - ``u_quant``
     - 3,865
     - 598
     - 734
     - 39
   * - ``u_requant``
     - 33,341
     - 4,003
     - 1,912
     - 42
   * - ``u_timing``
     - 3,429
     - 526
     - 620
     - 24
   * - ``u_trigger``
     - 7,013
     - 995
     - 1,047
     - 45
   * - ``u_weight_store``
     - 271,910
     - 44,872
     - 67,521
     - 2,784
   * - total
     - 686,472
     - 103,158
     - 123,191
     - 5,961

Limitations
~~~~~~~~~~~

Hold is reported but does not fail the run. Before clock-tree synthesis the
clock is ideal, and hold is repaired in layout once the skew is known.

Logic that drives an unused output of a kept module has no register or port
after it. OpenSTA lists its last pin as an unconstrained path, and the report
counts these dead-end pins instead of failing on them (80 in the run above).

Twenty-nine triplicated registers load in every cycle, because their ``we``
is tied high: the position, stage and lock state of each of the eight link
lanes, the link receiver's word crossing, two registers of the alignment
(``u_measure``, ``u_request``), and the ``u_now`` registers of the bypass unit
and the formatter. A clock gate on a constant enable could never shut, and
synthesis removed its latches, so these registers are built without a gate
(``GATED = 0`` of ``sae_tmr_reg``).

The plan estimated 200,000 to 250,000 cells. Synthesis gives about three
times that, mostly in the weight store and the encoder array, so layout takes
the design unit by unit.
