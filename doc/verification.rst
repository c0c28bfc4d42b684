Sigtuna-AE verification
=======================

The block is checked end to end against one transaction-level reference model
written in C from the interface specification. The SystemVerilog testbench
drives ``sae_top`` through its ports only, calls the model over DPI-C in every
cycle, and compares every output port bit for bit. A separate Python script
checks the model's encoder against onnxruntime.

Reference model
---------------

The model (``dv/model/sae_model.c``) is stepped once per clock cycle with the
lane words, the lane valid bits and the fast command of that cycle, and returns
the port values it expects in the same cycle. Register accesses are separate
calls. Cycle 0 is the first cycle after the internal reset releases, so its
inputs are sampled at the third rising edge after ``rst_n`` rises, and it is
phase 0 of BX 0.

Inside, the model works per cycle only where the specification is written in
cycles, which is the input link and the schedule:

* Each lane runs the word-lock rules on its own word stream. After a bad frame
  in hunt the lane drops one word, which moves its candidate one word later.
  The BX expected from a locked lane advances by one per frame whatever the
  verdict, so one frame with a bad CRC does not spoil the next.
* A frame is accepted for crossing b when the lane was locked at its header
  and its header arrived in a period whose BX is at most four below b. Used
  frames are kept per lane until their crossing is read, and a deskew clear
  drops the frames whose CRC word arrived before it.
* The alignment takes the first good frame of a participating lane after the
  start condition, measures frame B on every participant (with the 50-cycle
  cut-off), and asks for phase 9 of crossing B at the latest CRC word. The
  move is applied at the end of the current period, stretching it until the
  requested schedule reaches phase 0.
* Fast commands are collected during a period and applied at the next period
  start.

Everything else works per crossing. At phase 9 of a period the model collects
the used frames of the crossing, four cycles later it samples the mode, the
output lane count and the lane enables, and 40 cycles after phase 9 it
computes the frame from the bank that was active at the period start. The
calibration registers, ``QOFFSET`` and ``ZS_THR`` are taken at the read-out,
the thresholds and the prescaler at the computation. The
frame leaves in the ten cycles ending at phase 9 plus 76.

``dv/model/sae_model_test.c`` is a small self-test of the model (CRC check
value, every single and double SECDED error, rounding, and lock, alignment
and latency on lanes with fixed delays). Build it with
``gcc -std=c99 -O2 dv/model/sae_model_test.c dv/model/sae_model.c``.

The encoder arithmetic is one function, ``sae_network``, which the network
check calls as well. All sums are exact 32-bit integer sums, and the
requantization works on 64-bit products with a floor shift and an explicit
half-to-even correction.

The weight store is modelled as two arrays of 72-bit words with the Hsiao code
built from the column rule of the specification. Bank reads decode and write
back corrections, writes merge into the corrected word, and the staging
register for full-strobe halves of uncorrectable words is kept as in the
specification. The draining window after a swap is taken as 60 cycles.

Registers are one table with the access type, the reset value and the field
mask of each address. Every read also returns a mask of the bits that the
testbench can predict at the time it sees the response. Only BX, ORBIT, the
timing phase and the draining bit are masked.

Testbench
---------

``tb_top`` instantiates ``sae_top`` with the parameters ``CHANNELS`` and
``LATENT`` and runs one scenario chosen with ``+test=``. Inputs are driven on
the falling edge and the outputs and handshakes are sampled 1 ns later, just
before the rising edge, so combinational READY signals are seen correctly.

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - Lane senders (``sae_lanes``)
     - One sender clock for all lanes, a delay per lane of 0 to 40 cycles, a
       word slip by changing a delay by one (a dropped or a repeated word), a
       CRC error or a lost energy word on a chosen share of frames
   * - Patterns (``sae_pattern``)
     - Noise, shower, pile-up and all-saturating crossings at a chosen
       occupancy, 5% and 100% among them
   * - AXI4-Lite master
     - Separate queues per channel, random AW/W skew and VALID delays, random
       BREADY and RREADY, and a rush mode that drives every channel at once
   * - Fast commands
     - A queue that sends one command per cycle
   * - Scoreboard
     - Port-by-port comparison with the model in every cycle, plus the
       invariants below checked on the design's own outputs

The invariants are checked on what the design sends, independently of the
model:

* A frame without the realign flag carries the BX after the previous frame
  and starts exactly ten cycles after it. A frame with the flag starts 10 to
  19 cycles after the previous one.
* Once the schedule is aligned, the last word of the frame for BX b leaves
  exactly 76 cycles after the latest reference lane delivered the CRC word of
  b. Reference lanes are the enabled lanes that have not been slipped.
* Outputs and READY/VALID signals stay low during reset.
* RDATA, RRESP and BRESP stay stable while READY is low.

Which lanes of a crossing survive a resync or a link-reset depends on how
far each frame had got through the receiver when the deskew buffer was
cleared, which the specification does not fix to the cycle. For crossings
whose phase 9 lies from 10 cycles before to 48 cycles after a clear, the
scoreboard compares only the framing, the header word, the mode and the lane
count, and the trigger BX. The run prints how many frames were compared this
way.

Two watchdogs end a run. An AXI access unanswered for 4000 cycles fails, and
so does a gap of more than 60 cycles between frames once the first frames
are due.

Weights are loaded into bank 1 while bank 0 is active, a swap is armed, and
the senders start at BX 3480 so that the first alignment puts the schedule
just before the orbit wrap and the swap happens within a hundred crossings.
A write that may reach the weight store at the cutoff of a swap is accepted
with OKAY or SLVERR, and the model then applies it only if the design
answered OKAY.

Writes to registers that crossings sample at read-out (``MODE``,
``OUT_LANES``) are issued in the cycle after a read-out with all channels
driven at once, so the response normally comes before the next read-out.
Thresholds, the prescaler and calibration values are changed in a bypass
mode, where the trigger counters do not move.

Every run prints the check counts as ``N passed, N failed`` and then
``RESULT: PASS`` or ``RESULT: FAIL``, and exits nonzero on failure.

Building and running
--------------------

A build takes the channel and latent counts as parameters::

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique -j 8 -Mdir build/model/d64_16 --top-module tb_top \
     -GCHANNELS=64 -GLATENT=16 lint/verilator.vlt -f rtl/sae.f -f dv/tb/tb.f \
     dv/model/sae_model.c dv/model/sae_dpi.c -CFLAGS -O2
   build/model/d64_16/Vtb_top +verilator+seed+1 +verilator+rand+reset+2 +test=bitexact

``dv/tb/tests.txt`` lists the runs, one per line, as name, channels, latent
and plusargs, and ``dv/tb/c_files.txt`` lists the C files of the build.
``make test`` builds and runs every line, and lines that start with
``full:`` run only in ``make test-full``. Setting ``SAE_MODEL_TRACE`` in the
environment makes the model print lock changes, fast commands, alignments,
schedule moves and the calibrated energies of every crossing.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - ``bitexact``
     - 2,000 crossings of mixed patterns and occupancies in encoder mode on
       random calibration, thresholds and weights, bit-exact against the model
   * - ``full_bitexact``
     - The same over 20,000 crossings (``+crossings=20000``)
   * - ``bitexact`` on 32/8, 48/12, 64/12 and 64/8
     - The same in the smaller builds
   * - ``link_only``
     - Lanes and fast commands on the reset configuration, without any AXI
       access: lock, alignment, CRC errors, lost words, resync, link-reset and
       word slips
   * - ``first_cycle``
     - A read and a write driven in the first cycle after reset, with READY
       required high in that cycle, three times
   * - ``reset_mid``
     - Global reset in mid-frame with AXI accesses outstanding, an access in
       the first cycle after it, then relock, alignment and traffic
   * - ``link_reset``
     - Resync, link-reset, both in one period and orbit-zero in mid-traffic
   * - ``out_lanes``
     - Every mode with every output lane count, then lane count and mode
       changes every few crossings
   * - ``thresholds``
     - A weight image with a known constant score, high and low thresholds
       one below, at and one above it, and prescaler values 0, 1, 2, 3 and 7
   * - ``saturate``
     - All channels at 0xFFFF with maximum gain, at several exponent offsets,
       in every mode
   * - ``lanes_spread``
     - Lanes spread over the whole window with CRC errors, lost words and
       word slips on lanes that are not the latest, then the link counters
   * - ``registers``
     - Reset values, random strobes, read-only and reserved values, DECERR
       holes and upper address bits, then full queues of concurrent reads and
       writes with back-pressure
   * - ``swap_race``
     - Bursts of writes to the shadow bank aimed at the swap cutoff, three
       times, then a read-back of both banks
   * - ``weights_mixed``
     - Random reads and partial writes to both banks with back-pressure,
       including the active bank, then a read-back
   * - ``resync_reload``
     - Resync and link-reset while the shadow bank is being reloaded, then a
       read-back, a swap and traffic on the new weights
   * - ``cov_fast_commands``
     - In each mode in turn, an orbit-zero followed by a resync, a link-reset
       and a bank-swap command, each with traffic after it

Network check
-------------

``dv/onnx/check_network.py`` builds the model as a shared library, calls
``sae_network`` through ctypes, and runs the same weights through
onnxruntime. It draws ten weight sets over the builds 64/16, 64/12, 64/8,
48/12 and 32/8 and 1,000 activation vectors per set, and compares all hidden
and latent values of every input. Any difference fails the run.

Each layer of the graph is a ``QLinearMatMul`` with unsigned 8-bit operands,
and the other nodes only move values between types:

* The layer input (activations 0 to 127, or the signed hidden values) is
  offset by 128 and fed as uint8 with zero point 128. The weights are stored
  offset by 128 as uint8 with zero point 128. The uint8 by uint8 kernel sums
  exact products in 32 bits, whereas the uint8 by int8 kernel on x86 can
  saturate pairs of products in 16 bits and was seen to give wrong sums.
* The bias is added inside the same sum. The input is extended by 522
  constant columns, 521 that read 127 after the zero point and one that reads
  1, and the weight column of output j holds the digits of its bias ``B`` in
  those rows (``B = 127 * q + r`` with ``r`` in -63..63 and ``q`` spread over
  the 521 digits of at most 127). This covers the whole signed 24-bit range,
  and the sum ``acc + B`` stays below 2^24 in magnitude.
* The per-column ``b_scale`` is ``M / 2^R``, which float32 holds exactly
  because M has 16 bits. ``a_scale`` and ``y_scale`` are 1 and the output zero
  point is 128, so the output is ``sat8(round(float32((acc + B) * M / 2^R)))``
  with the round to nearest even of the CPU.
* ReLU is taken after the requantization as a maximum with 0 on the columns
  that enable it. This equals the ReLU before the multiply because M is not
  negative and the rounding and saturation are monotonic.

The float32 product is exact whenever it matters if the shift is at most 16.
The product ``t * M`` of the saturated sum t and the multiplier is exact below
2^24, and a result below 128.5 in magnitude needs ``|t * M| < 128.5 * 2^R``,
which is below 2^24 for R up to 16. Larger products give results of at least
256 in magnitude, which the monotonic float rounding keeps in saturation. The
same bound makes the 24-bit saturation invisible: for M of at least 1 and R
of at most 16, a sum clipped at 2^23 already saturates the 8-bit result, and
for M = 0 the result is 0 either way. The test weights are therefore drawn
with shifts of 0 to 16 only, and the 24-bit saturation is not exercised as a
separate step. Biases cover the full 24-bit range and multipliers the full
16-bit range, and most sets scale typical sums into the 8-bit range so that
about half of the latent values are neither zero nor saturated.

Run it with ``python3 dv/onnx/check_network.py`` after
``pip install onnx onnxruntime numpy``.

Coverage
--------

``make test`` builds every testbench with Verilator line and user coverage
(``--coverage-line --coverage-user``), and each run writes its own coverage
file to ``build/test/coverage``. ``make coverage`` does not simulate. It merges
those files with ``verilator_coverage``, writes an lcov file and annotated
sources to ``build/coverage``, and checks the figures and the cover points.
It fails when a run of the last ``make test`` left no coverage file, unless
that run is listed in ``dv/known_issues.txt``. Note that a run which stops on
a failure writes no coverage file.

Both figures count ``rtl/`` only, summed over instances, builds and runs. A
line is hit when any coverage point on it was hit. The branches are
Verilator's ``if`` and ``else`` points plus every ``case`` item. The target is
90% of lines and 90% of branches over the whole design, and the script prints
the figures of every file.

A line that no test can reach is listed in ``dv/coverage/exclusions.txt``
with a piece of its source text and the reason, for example the default of a
``case`` that already lists every value. An entry whose text no longer
matches its line fails the check, so the list cannot drift when the RTL moves.
No unit is excluded as a whole.

The cover points of the test plan are SVA cover properties in
``dv/coverage/sae_cov_points.sv``. They are bound into the design, so the RTL
carries none of them, and every build compiles them. A point bound into a
unit also counts when that unit's own testbench hits it. Every point must be
hit at least once.

.. list-table::
   :header-rows: 1

   * - Cover points
     - Bound into
     - Hit when
   * - ``c_<mode>_<n>_lanes`` (nine)
     - ``sae_formatter``
     - A frame is assembled in each mode (``encoder``, ``zero_sup``,
       ``top12``) with each output lane count from 2 to 4
   * - ``c_<command>_<mode>`` (twelve)
     - ``sae_top``
     - Each fast command (orbit-zero, resync, link-reset, bank swap) arrives
       while each mode is configured
   * - ``c_slip_relock``
     - ``sae_link_lane``
     - A lane loses lock more than 100 crossings away from the orbit wrap and
       locks again
   * - ``c_all_saturated``
     - ``sae_top``
     - Every calibrated energy of one crossing is 0xFFFF
   * - ``c_scrub_fix_and_write``
     - ``sae_weight_maintenance``
     - A scrub corrects a word while a slow-control write to the same word is
       one or two stages behind it
   * - ``c_swap_with_shadow_write``
     - ``sae_weight_store``
     - A bank swap happens in a cycle in which a slow-control write to the
       shadow bank is offered to the weight store
   * - ``c_resync_reload``
     - ``sae_top``
     - A resync takes effect less than 32 cycles after a weight write, that
       is while a bank is being loaded
   * - ``c_read_queue_full``, ``c_write_queue_full``
     - ``sae_axil_decoder``
     - A slow-control order queue holds four requests
   * - ``c_read_decerr_behind_stall``, ``c_write_decerr_behind_stall``
     - ``sae_axil_decoder``
     - A request without a child leaves the queue while the head request still
       waits for its child
   * - ``c_array_*``, ``c_scrub_*``, ``c_axi_read_*`` (clean, corrected,
       uncorrectable)
     - ``sae_weight_array_port``, ``sae_weight_maintenance``
     - Each SECDED outcome on array reads, scrub reads and slow-control reads

The corrected and uncorrectable outcomes, and the scrub correction next to a
write, need an upset in a stored word. The top-level runs cannot make one
through the ports, and only the weight store testbench makes one (it forces
flipped codewords into the bank registers).

Known limits
------------

The model follows the most natural reading where the specification leaves
the cycle open. These choices are the ones most likely to differ from the
design: the cycle in which a moved schedule takes effect, the frames that a
resync drops from the deskew buffer (those whose header arrived before the
period start), and the counting of a zero-length move in ``ALIGNS``.

SECDED corrections, uncorrectable words, the staging register and the
scrubber cannot be reached through the ports without an upset, so the
top-level runs see only clean banks. Upset injection is not part of these
runs.
