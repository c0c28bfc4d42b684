Sigtuna-AE implementation
=========================

Sigtuna-AE is synthesized to the ASAP7 predictive PDK with the stock OpenROAD
flow scripts and timed with OpenSTA. ``make synth`` builds the default
configuration (64 channels, 16-value latent, top ``sae_top``), times it at the
slow and fast corners, checks that synthesis kept every redundant copy and
checks the port budgets of the unit layouts. It runs outside ``make ci`` and
needs ``FLOW_HOME`` to point to the flow scripts.

Synthesis and timing
--------------------

Flow
~~~~

The flow reads the RTL through the slang frontend, from the same file lists as
simulation, and maps it to the RVT cells of the slow corner. Synthesis is
hierarchical, and ``syn/keep.tcl`` keeps the units and every laid-out module
as modules of their own (see `Unit port budgets`_). The netlist is copied to
``build/synth/sae_top.v``, where the gate-level and power runs read it.

OpenSTA then times the netlist in a separate run per corner:

.. list-table::
   :header-rows: 1

   * - Corner
     - Libraries
     - Reports
   * - WC
     - SS, 0.63 V, 100 C
     - setup (``setup_wc.rpt``), hold, constraint checks (``checks.rpt``),
       unit port budgets (``units.rpt``), reset release (``reset_wc.rpt``)
   * - BC
     - FF, 0.77 V, 25 C
     - hold (``hold_bc.rpt``), setup, reset release (``reset_bc.rpt``)

The two corners are not loaded into one run because the platform's FF and SS
libraries disagree on the arcs of the XOR and XNOR cells, and OpenSTA would
then time those cells at the fast corner with slow-corner arcs.

Last, ``scripts/synth_report.py`` reads the reports and the netlist. It fails
on a missing report or section, a report line it cannot parse, an unconstrained
register data pin or output, negative setup slack at WC, a redundant copy
that synthesis merged or removed, a laid-out unit whose neighbours take
more of the period than its layout allows, or a reset release that misses
(see `Reset release`_). It prints cells, area and flops
per unit and the worst paths into ``build/synth/summary.md``.

Keeping the redundant copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Yosys merges flops and latches that see the same inputs. The RTL marks the
copies in ``sae_tmr_reg``, ``sae_reset_sync`` and ``sae_clock_gate`` with
``(* keep *)``, but the slang frontend attaches the attribute to the wire only,
and the three copies then come out of the flow as one cell. ``syn/keep.tcl``
therefore runs right after the design is read and moves the attribute from
each kept wire onto the cell that drives it. It then drops the wire attribute,
because a kept wire also keeps an unused inverter behind every flop that has
only an inverted output.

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
instance names with dots, as ``flatten`` does, so a copy has the same name
whether the module around it is kept or flattened.

Reset synchronizers
~~~~~~~~~~~~~~~~~~~

``sae_top`` has three reset synchronizers (``g_reset[0..2].u_reset_sync``),
one for each copy of the triplicated state (``rst_tmr_n``). Each has its own
first stage (``stage1``), and its second stage (``stage2``) takes the majority
of all three first stages. ``rst_n`` clears both stages at once. When it rises
clear of a clock edge, the copies release on the second rising edge after it.
When it rises so close to an edge that one first stage resolves differently
from the other two, that stage is outvoted and the three copies still release
together, on the edge that the other two give. An upset in a first stage is outvoted in
the same way and resets nothing, while an upset in a second stage resets its
own copy for one cycle, which the voters repair.

Each copy writes its majority around its own first stage (its own first
stage selects between the OR and the AND of the other two). The three votes
therefore have different inputs, and synthesis keeps three gates where it
would otherwise merge the identical majorities into one, whose glitch at a
clock edge would reset every copy at once. The netlist of d00f499 has one
vote driver in each synchronizer.

The majority adds one gate between the stages. Like the rest of the reset
tree, it is timed only with ``SAE_TIME_RESETS=1`` (see below).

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
   * - Input delay, every input but the clock ports
     - max 500 ps, min 50 ps at ``sae_top``, min 0 ps at a laid-out unit
     - the neighbouring logic gets a fifth of the period. The concentrator's
       flops have at least 50 ps of contamination delay, while a unit output
       inside the block promises none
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

A part laid out below its unit's clock gates takes the gated clocks as input
ports whose names end in ``gclk``. The lanes of requantization
(``sae_requant_lane``) take the four stage clocks this way, its bias
read-ahead (``sae_requant_readahead``) takes the pipeline clock, and the lane
and control parts of the deskew buffer take the unit clock. The SDC
defines clock ``clk`` on these ports as well as on ``clk``, so the part's flops
are timed with the core clock. A flop clocked straight from such a port counts
as ungated when the layout flow picks the reference pin of the port delays
(see the layout document), because its gate lies outside the part.

OpenSTA infers the gating check at the AND of every ``sae_clock_gate`` and
times the enable latches with time borrowing. A latch that borrows shows zero
slack at its D pin, and the borrowed time reappears at the gating check, so the
reports list flops, latches, outputs and gating checks apart.

The SDC has two exceptions:

- A false path from the enable latches to register clock pins. The voted
  enable reaches the gated flops only through the AND, as their clock. The
  gating check at the AND input already times it, and the rest is a clock
  path, which would otherwise stay unconstrained.
- The reset is held inactive (``set_case_analysis`` on the reset ports and
  the synchronizer outputs) unless ``SAE_TIME_RESETS=1``. In the synthesized
  netlist each synchronized reset drives thousands of pins from one flop, and
  its transition of several nanoseconds would spill into every gate that also
  uses the reset as data. The unit layouts set ``SAE_TIME_RESETS=1`` and time
  recovery and removal inside each unit. ``make synth`` sets it only for the
  copy of the netlist whose reset nets it has buffered (see `Reset release`_).

Reset release
~~~~~~~~~~~~~

The block's reset is released by three synchronizers, whose outputs
(``rst_tmr_n``) reset the three copies of every triplicated register, and
their majority (``rst_core_n``) resets everything else. Each of these nets
reaches thousands of pins, and the unit layouts only see their own part of
it, from a reset port that they take at the default input budget. ``make
synth`` therefore times the release of the whole block on a copy of the
netlist with buffered reset nets, in two steps:

1. ``syn/reset_tree.tcl`` reads the netlist into OpenROAD with the platform's
   LEF and WC libraries, flat, and buffers without placement every net of
   ``sae_top`` itself that reaches an asynchronous set or clear pin (``rst_n``,
   the three synchronizer outputs and the voted reset). Every instance of a
   laid-out module (the ``instance`` lines of ``units.rpt``) takes each of its
   resets through one port buffer, as its layout does, and fans it out behind
   that buffer. The port buffers and the loads outside the laid-out units are
   fanned out from the root. Every buffer is a ``BUFx4f`` with at most 16
   loads, grouped by name so that one buffer serves one part of the
   hierarchy. A reset net made inside a unit with more than 16 such loads
   would be left unbuffered, and the summary fails on it. The buffered
   netlist is written to ``reset_tree.v`` and the trees to
   ``reset_tree.txt``.
2. ``syn/reset_sta.tcl`` times that netlist at WC and at BC with
   ``SAE_TIME_RESETS=1``, an ideal clock and no wires, like the other runs.
   For the paths from ``rst_n`` and from the synchronizers apart, it writes
   the worst recovery and removal slack at the asynchronous set and clear
   pins and the worst setup and hold slack where the reset reaches data pins,
   outputs or clock-gate enables as logic. It also writes the latest and
   earliest arrival of each reset at the port buffer of every laid-out
   instance (``reset_wc.rpt``, ``reset_bc.rpt``).

The summary fails on a missing or unparsed reset report, on negative slack in
any of these checks at either corner, and on a unit reset port that the
reset reaches at WC after the port's input budget in ``units.rpt`` (500 ps,
the delay at which the unit's layout times recovery and removal from that
port) or at BC before the clock edge.

On the netlist of 0212e83, for example, each synchronizer output reaches
7,425 pins and the voted reset 6,613, the trees take 2,205 buffers, and the
latest unit port is the slow-control port of calibration
(``u_calib/u_csr_slave``), reached at 371.0 ps at WC. The closest check is
removal at BC, with 68.9 ps at ``u_encoder/u_array.u_mul_tag``.

The trees are our own, balanced and without wires, so the figures hold for a
block whose reset tree is no slower. The margin left at the unit ports has
to cover the wires of the block's reset tree and the clock skew between the
synchronizers and the units, which only a layout of the whole block gives.

Unit port budgets
~~~~~~~~~~~~~~~~~

Each unit layout (see the layout document) is timed with the port delays of
``syn/constraints.sdc``. The budget of a port is the time that the unit leaves
to the logic outside it on that port. An input arrives that long after the
clock edge, and an output must be ready that long before the next one. The
layouts add up to a timed block only if the logic around every unit keeps to
these budgets, and only the whole netlist shows whether it does. ``make synth``
therefore splits the paths at every port of every laid-out unit and measures
both sides.

The laid-out units are the modules named by ``DESIGN_NAME`` in
``syn/pnr/*.mk``, the parts of the large units included. Every instance of
them in ``sae_top`` is checked. Among them are the
32 encoder columns, 148 register files (80 in the weight store, 64 in the
deskew lanes and 4 in the formatter), 42 SECDED decoders (40 in the array
port and 2 in the maintenance pipeline), the two maintenance read picks, the
sixteen requantization lanes, the eight deskew lanes and the eight link
lanes.

The weight store is covered by the parts below it. The swap, the scrubber,
the init engine, the scrub pacing (``sae_weight_scrub_pacing``), the
counters, the maintenance pipeline and the slow-control child are laid out
whole. The array port is split into a control part (``sae_weight_port_ctrl``)
with the read requests, tags and counts, and 40 slice parts
(``sae_weight_port_slice``), each with its decoder, data register and
write-back codeword. Each bank holds its 40 slices
(``sae_weight_bank_slice``), each a register file with its read address and
write source choice, its write decode with the branches of the shared write
buses (``sae_weight_bank_decode``) and the pick of the maintenance read word
(``sae_weight_maint_pick``). What stays in the store, the banks and the array
port is wiring, the read decode and read word pairs of each bank, the bank
write enables and clock gates with their enables (see "Units laid out by
their parts" in the layout document).

The maintenance pipeline works on one word at a time, so it needs only one
of the 40 read words of a bank. Each bank picks that word next to the slices
that drive it, and the pipeline takes one codeword per bank, with 424 port
bits in all. Taking the words of every slice of both banks instead would
give it 5,760 input bits of read data alone. We make the pick a laid-out
part of each bank rather than glue logic in the bank, so that a layout and
the port budgets cover it. It is purely combinational, a balanced tree of
two-way picks with one level per select bit, and its 2,960 port bits set the
size of its die. The select is the slice of the pipeline's read stage
(``bank_rd_pick``), which is triplicated and voted, so no plain register
selects a word that the pipeline may write back. An upset in such a register
would hand the pipeline another slice's word, and a write would merge into
it and store it with valid check bits.

The encoder and the bypass unit keep their own logic in parts as well. The
encoder's period counter ``sae_encoder_period`` is laid out whole, the operand
registers and zero flags of the array sit in ``sae_encoder_operands``, and the
bypass holds its input registers in ``sae_bypass_input`` and its result
booking, payload and result register in ``sae_bypass_booking``. What is left
in ``sae_encoder``, ``sae_encoder_array`` and ``sae_bypass`` is wiring, the
tag registers of the array and clock gates.

A unit has ports in the netlist only if synthesis keeps it as a module.
``syn/keep.tcl`` sets ``keep_hierarchy`` on two groups of modules:

- the units, the modules one level below the top, so that the summary can
  count cells per unit
- every module whose definition is named by a ``DESIGN_NAME`` in
  ``syn/pnr/*.mk``, wherever it sits in the hierarchy

The script reads the names from the ``syn/pnr`` folder next to itself, so a new
layout configuration is kept without a change to the script. The slang frontend
gives every instance a module of its own, named after the definition and its
first instance (``sae_regfile$sae_top.u_formatter.u_enc_buf``), and adds no
attribute with the definition name, so we take the name up to the first dollar
sign. The same script also runs in the layout flow of each unit, where it keeps
the laid-out parts inside that unit as well. The flow's own rule
(``SYNTH_HIERARCHICAL=1``) then keeps every module above 1,000 gate equivalents
and flattens the rest, and since it only adds the attribute, the small laid-out
parts such as the SECDED decoders stay as well.

``syn/unit_budget.tcl`` runs at the end of the WC run and writes two times
for every port bit into ``units.rpt``:

.. list-table::
   :header-rows: 1

   * - Time
     - Measured as
     - Limit at an input
     - Limit at an output
   * - Before the port
     - the latest arrival at the driver of the port's net
     - B (far side)
     - 2500 ps - B (near side)
   * - After the port
     - the period less the earliest required time at the loads downstream of
       the port, which includes their setup time
     - 2500 ps - B (near side)
     - B (far side)

Here B is the port's budget. Both times are the worst over all paths through
the bit, so the two sides may come from different paths. The far side is
spent outside the unit and must fit in the budget. The near side is spent
inside the unit and must fit in the rest of the period, which is what the
unit's layout will be held to. The summary prints per module the listed port
bits, the range of budgets and the smallest margin on each side, the ten
buses with the smallest margins, and for every bus over budget the worst bit
with the path through it. That path is found by walking back from the port
along the latest arrivals and forward along the smallest slacks.

Budget table
^^^^^^^^^^^^

Most ports keep 500 ps on each side, which is also what the block's own ports
get as the concentrator budget of the requirements. A port whose neighbours
need more is listed in ``syn/budgets.tcl`` with its own budget, for a whole
bus or for a range of its bits. The SDC applies the table only when the
layout flow constrains one laid-out module (the flow exports ``DESIGN_NAME``
and ``SDC_FILE``), and only as maximum delays. The minimum delays stay, and
the whole-block synthesis keeps the uniform values since ``sae_top`` has no
entries.

The table is written by ``scripts/derive_budgets.py`` from the ``units.rpt``
of a ``make synth`` and names the commit of that netlist in its first line::

   python3 scripts/derive_budgets.py build/synth/units.rpt --commit 9e267c1

For every port the script takes, over all instances and bits of the bus, the
largest far side F and the largest near side N. A port with F of 500 ps or
less is not listed. Otherwise its budget is

   B = F + (2500 ps - F - N) / 2, rounded to 10 ps,

so both sides keep the same margin. A bus with less than 100 ps left to share
is split into single bits, and a bit that still has less than 100 ps is
listed with B = F rounded up and left failing, with a comment in the table.

When only some units change, the table of the earlier netlist can be kept
for the others, so that their layouts stand::

   python3 scripts/derive_budgets.py build/synth/units.rpt --commit 0bb599e \
     --keep syn/budgets.tcl \
     --modules sae_weight_bank_decode,sae_weight_bank_slice,sae_weight_maintenance,sae_weight_port_ctrl,sae_weight_swap

The named modules get their budgets from the new netlist. Every port of the
other modules keeps its listed budget, or the SDC's value, and where a net
joins a kept port to a named module, only the end in the named module moves
to meet it. Such a bus of a named module is split into single bits, so that
each bit meets its own neighbour. The first line of the table names both
sources.

A new laid-out module between two kept ones usually needs its neighbours
derived again as well, because the kept far sides of both neighbours still
count the logic that has moved into the new module. For the bank write
decode, the slices, the maintenance pipeline and the swap state (whose kill
outputs start a path through the maintenance pipeline into the decode) had
to be derived with it before no bit was left short. The port control was
derived with them as well, because with its kept budgets the decode's first
layout had only 240 ps from the write-back enables to the write words and
missed WC setup by 24.8 ps. The command above, run on the netlist of 0bb599e
with the table before that commit, writes the current table.

Both ends of a net between two units must agree as well. The driving output
must be ready at 2500 ps less its budget, and the receiving input is laid
out for an arrival at its own budget, so the two layouts fit together only if
the first is no later than the second. For one net the rule above puts both
at the same time, but across a bus the worst bits of the two ends may differ,
and the other end may keep 500 ps. For example, if the read data of the
register files (``sae_regfile`` ``rd_data``) takes up to 1,515.6 ps outside a
file and up to 101.9 ps inside, it gets B = 1,960 ps and must be ready 540 ps
after the clock. The maintenance read pick takes these words through the bank
slice with no logic between, and its ``rd_data`` input would assume 500 ps.
For every net from a unit output straight to a unit input (``link`` lines in
``units.rpt``), where either end is listed, the script moves the driver no
later and the receiver no earlier than the middle of the times that fit both
ends, and lists the other end too. The pick's input in the example then
gets B = 540 ps. Nets with glue logic between the two units are not
matched this way, and only the far-side check holds them.

A path that runs from an input of a unit straight through to one of its
outputs, as in the SECDED decoders, the register files' read ports or the
ready handshakes of the register children, is held in the unit's layout to
the period less both budgets. The rule above gives each end half of the same
path's slack, so only the synthesized delay inside the unit would be left,
with nothing for its wires. ``syn/unit_budget.tcl`` therefore walks forward
from every input of every unit, through the logic inside it up to register
and latch data, clock and reset pins, and writes a ``through`` line for every
output on the way with the longest delay T, taking the slower edge of every
arc. Where the two budgets of such a pair leave less than T and a third of the
path's slack S, the script gives the input F + S / 3 and the output F + S / 3
(each rounded down to 10 ps), and neither end may move past these later when
nets between units are matched. Where two such units follow each other on
one net and both limits cannot hold, the net's two ends meet in the middle of
them. At the end the script lists as short every pair whose budgets leave
less than T inside, every matched net whose driver is still late, and every
budget outside the times that fit its port.

The ready handshake of the timing unit's register child is an example, with
the figures of an earlier netlist. ``wr_rsp_ready`` arrives at 679.4 ps, the
unit adds 41.3 ps before ``wr_req_ready``, and the decoder needs 500.8 ps after
that, which makes S 1,278.5 ps. The input's limit is 1,100 ps and the output's
920 ps. The decoder's ``child_wr_rsp_ready`` that drives the input runs
straight through the decoder too, and the net's two ends meet in the middle at
1,140 ps. The pair therefore gets 1,140 ps and 920 ps in place of 1,320 ps and
1,140 ps, which leaves 440 ps inside.

Note that a port over budget is not a failing path in the block. The path may
still have slack in ``make synth``, but no layout covers it, because the unit
on one side was signed off with less logic outside than the block puts there.

A few ports are treated apart:

- An input driven straight from an input of ``sae_top`` has no far side to
  check, because the unit layout sees the same input delay and driving cell.
  Its near side is checked like any other.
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
elaboration that is not in the netlist, a port over budget on either side, a
net from one unit straight to another where the driver may be ready later than
the receiver assumes, or a path straight through a unit whose delay inside
does not fit in the period less its two budgets. A net with 500 ps at both ends
is only counted, because the uniform values let the two layouts claim 1,500 ps
of the same period. Only the far-side check holds each of them to its share.

Chains of control through several laid-out modules leave each module only a
small share of the period, and the derivation cannot then give every module
its 100 ps. The weight store keeps such chains short. The swap gives only
``array_quiet``, instead of read and scrub permissions that would follow
``array_en`` in the same cycle into the scrubber and the slow-control child,
and the permissions are built where they are used. The scrubber asks for a
word from ``draining`` alone, because outside a swap the shadow bank is free in
every cycle, and ``array_quiet`` only chooses the bank of the address. The
slow-control child picks the oldest read for both values of ``array_quiet``
and chooses between the two requests last.

The first line of ``syn/budgets.tcl`` names the netlists that its entries
were derived from. ``make synth`` checks the table against its own netlist.
When the check fails after a change of the RTL, the table is derived again, in
full or only for the changed modules as above. The Measured results section of
the README gives the sources of the current table and the outcome of the
check.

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

The summary then also fails on the missing BC reports unless the BC timing
is run as well (``SAE_CORNER=BC`` and ``$BC_LIB_FILES``).

Limitations
~~~~~~~~~~~

Timing uses ideal clocks and no wire load, so it says nothing yet about clock
skew or routing. Hold is reported but does not fail the run, because hold is
repaired in layout once the skew is known.

Logic that drives an unused output of a kept module has no register or port
after it. OpenSTA lists its last pin as an unconstrained path, and the report
counts these dead-end pins instead of failing on them.

Twenty-nine triplicated registers load in every cycle, because their ``we``
is tied high: the position, stage and lock state of each of the eight link
lanes, the link receiver's word crossing, two registers of the alignment
(``u_measure``, ``u_request``), and the ``u_now`` registers of the bypass unit
and the formatter. A clock gate on a constant enable could never shut, and
synthesis removed its latches, so these registers are built without a gate
(``GATED = 0`` of ``sae_tmr_reg``).

The block is about three times the 200,000 to 250,000 cells of the early size
estimate, mostly in the weight store and the encoder array, so layout takes
the design unit by unit.
