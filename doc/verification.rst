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
calls. Cycle 0 is the first cycle after the internal reset releases. Its
inputs are sampled at the third rising edge after ``rst_n`` rises, and it is
phase 0 of BX 0.

Inside, the model works per cycle only where the specification is written in
cycles, which is the input link and the schedule:

* Each lane runs the word-lock rules on its word stream. After a bad frame
  in hunt the lane drops one word, which moves its candidate one word later.
  The BX expected from a locked lane advances by one per frame whatever the
  verdict, so one frame with a bad CRC does not spoil the next.
* A frame is accepted for crossing b when the lane was locked at its header
  and its header arrived in a period whose BX c is at most four below b. The
  model numbers every period, full or short, and files the frame under the
  period that comes b - c periods after the one of its header. The frame is
  used only if that period is a full period of crossing b and the frame was
  stored after the last deskew clear.
* A deskew clear happens in the first cycle of the full period at which a
  resync or link-reset takes effect. Frames whose CRC word arrives in that
  cycle or later are kept, older ones are dropped. After a link-reset the
  lanes are in hunt from that cycle, so the frame in flight is judged in hunt.
* The alignment takes the first good frame of a participating lane after the
  start condition, measures frame B on every participant (with the 50-cycle
  cut-off), and asks for phase 9 of crossing B at the latest CRC word. The
  request is pending from three cycles after that word.
* At the last cycle of every period and in every added cycle the model
  applies the four schedule rules of the specification. A move to a later
  schedule adds cycles, one to an earlier schedule gives the crossings that
  no longer fit two-cycle short periods, and a move of ten or more cycles
  later, or more than 49 earlier, changes the BX sequence.
* Fast commands are collected and applied at the next full period start.

Everything else works per crossing. At phase 9 of a period the model collects
the used frames of the crossing, five cycles later (the read-out) it samples
the mode, the output lane count and the lane enables, and 40 cycles after phase
9 it computes the network from the bank that was active at the period start.
The calibration and trigger registers are kept as short histories of the values
with the cycle each takes effect, and each is looked up where the specification
says the design takes it: pedestal and gain per channel word three cycles after
the word is on ``lane_data``, ``QOFFSET`` at phase 9 plus 8, ``ZS_THR`` at
phase 9 plus 11, and the thresholds and the prescaler at the trigger
comparison, 40 cycles after phase 0 of the next full period (phase 9 plus 41
without a move). The trigger bits and counters are settled at that comparison.
The frame leaves in the ten cycles ending at phase 9 plus 62. A lowered
``PRESCALE`` can leave the selection count at or above it. The next encoder
crossing then reads a nonzero count and is not selected, and its count step
returns the count to 0, which selects the crossing after it.

A short period is not read out and does not reach the encoder, and the
prescaler and the trigger counters do not see it. Its frame is built when it
leaves, in the two cycles ending 62 cycles after the period's last cycle, on
the lane count of the frame just before it. For example, after an earlier
move by 9 cycles the model sends the full frame of crossing P, then the short
frames of P+1 and P+2 back to back, then the full frame of P+3 at the
latency of the new schedule.

``dv/model/sae_model_test.c`` is a small self-test of the model (CRC check
value, every single and double SECDED error, rounding, lock, alignment and
latency on lanes with fixed delays, the moves of the specification's
table, earlier by 1, 9, 10, 25, 39 and 49 cycles and later by 1 and 9, a
bank-swap command in every cycle from C-12 to C+1 and the other fast commands
in the cutoff's period, the release of the old bank with 0, 3, 7 and 9 added
cycles after the cutoff, in encoder mode and with the encoder clock off, and
``PRESCALE`` lowered from 7
to every smaller value at every count). ``make model-test`` builds and runs
it. ``make test`` and ``make test-full`` start with it, and a fault in the
model stops the runs that take their expected values from it.

The encoder arithmetic is one function, ``sae_network``, which the network
check calls as well. All sums are exact 32-bit integer sums, and the
requantization works on 64-bit products with a floor shift and an explicit
half-to-even correction.

The weight store is modelled as two arrays of 72-bit words with the Hsiao code
built from the column rule of the specification. Bank reads decode and write
back corrections, writes merge into the corrected word, and the staging
register for full-strobe halves of uncorrectable words is kept as in the
specification. The old bank drains up to cycle D, the 43rd cycle after the
cutoff C that belongs to a full period, in every mode and whatever the encoder
clock does. The model counts the added cycles and short periods of its
schedule, so D is C+43 without a move and, for example, C+52 after nine added
cycles behind C+40. Until D is reached the model reports it as if no further
such cycle came. Every crossing takes the bank that was active at the start of
its period, so the crossings up to the cutoff's own use the old bank. In the
cutoff cycle itself the three STATUS registers still show the old roles, while
a bank write passed in that cycle already meets the new ones. A bank-swap
command from the cutoff's period is folded into the swap without arming it,
so it never shows as pending.

Pass cycles
~~~~~~~~~~~

The register decoder hands each access to its register child in a pass
cycle, and the specification fixes when a write takes effect and which
values a read returns from that cycle. The DPI layer (``sae_dpi.c``) works
the pass cycles out from what the testbench reports: the cycle in which a
write has had both its AW and W handshakes, the AR handshake of a read, and
the first cycle in which a response is on BVALID or RVALID. In each cycle it
decides which requests were passed in the cycle before, using the three
conditions of the specification (one or two cycles after the handshake,
after the previous request of the same direction, and room in the child).
The weight store has room for four requests per direction and every other
register file for one.

Some requests are timed. They reach the model in the cycle after their pass
cycle, before the model steps that cycle, so a write is in effect from there
on and a read returns the state the pass cycle left behind. The following
are always timed:

* writes to ``MODE``, ``OUT_LANES``, ``LANE_EN``, ``CLK_EN`` and ``SWAP``,
* writes to ``LOCK_GOOD`` and ``LOCK_BAD``,
* writes to the calibration registers, ``THR_HI``, ``THR_LO``, ``PRESCALE``
  and ``ZS_THR``,
* reads of the global, timing and weight store STATUS registers.

A lane verdict takes ``LOCK_GOOD`` and ``LOCK_BAD`` as they are two cycles
after the frame's CRC word, but a write in effect then may not have reached
the model when the CRC word arrives. The model therefore judges each frame at
its CRC word and decides the lock again two cycles later, and where the
decision changes it also corrects the lock state of a header that arrived in
between.

A test can also mark other requests as timed, which the swap races do for
their shadow-bank writes. Every other access still reaches the model at its
first response cycle. For example, a MODE write whose AW and W
handshakes are both in cycle H is passed in H+2 with empty queues and reaches
the model before it steps H+3, so the crossing read out in H+3 already uses
the new mode.

A response that appears before the DPI layer has found a pass cycle for its
request, or a request still not passed 300 cycles after its handshake, fails
the run with the request printed. This checks the pass-cycle rules against
the design in every top-level run, not only in the race tests.

Registers are one table with the access type, the reset value and the field
mask of each address. Every read also returns a mask of the bits that the
testbench can predict at the time it sees the response. Only BX, ORBIT and
the timing phase are masked.

Testbench
---------

``tb_top`` instantiates ``sae_top`` with the parameters ``CHANNELS`` and
``LATENT`` and runs one scenario chosen with ``+test=``. Inputs are driven on
the falling edge and the outputs and handshakes are sampled 1 ns later, just
before the rising edge, so combinational READY signals are seen correctly.

Every run starts the design from random flop and latch values
(``+verilator+rand+reset+2``), and the testbench drops ``rst_n`` at 0.5 ns.
In silicon a flop is cleared while its asynchronous reset is low, but in
simulation only on the falling edge. A synchronizer whose stages come up low
would leave the flops behind it at their random values until their first
clock edge, which for a gated flop can come late. The testbench therefore
forces the stages of the three synchronizers high until 0.3 ns, so that all
reset nets fall with ``rst_n``. It checks at 0.4 ns and 0.6 ns that they
started high and fell, and switches the assertions on at 0.6 ns. Without the
forced start, zero suppression can see a valid later beat with no first beat
before it, left over from the random start state.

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
     - Every bit of every output and trigger port compared with the model in
       every cycle, plus the invariants below checked on the design's own
       outputs

The invariants are checked on what the design sends, independently of the
model:

* A frame without the realign flag carries the BX after the previous frame.
  Short frames never carry the flag.
* A full frame lasts ten cycles and starts 10 to 19 cycles after the full
  frame before it, or 1 to 10 cycles after the end of a short frame before
  it. A short frame lasts two cycles and starts in the cycle after the frame
  before it ends.
* Once the schedule is aligned, the last word of the full frame for BX b
  leaves 62 cycles after the latest reference lane delivered the CRC
  word of b. Reference lanes are the enabled lanes that have not been
  slipped.
* Outputs and READY/VALID signals stay low during reset.
* RDATA, RRESP and BRESP stay stable while READY is low.

Frames next to a resync or a link-reset are compared in full like any
other. The run prints how many frames it saw and how many of them were short.

Two watchdogs end a run. An AXI access unanswered for 4000 cycles fails, and
so does a gap of more than 60 cycles between frames once the first frames
are due. A request that is still unanswered when the run ends fails it too,
and the message gives its direction, address and handshake cycles. A reset
drops the requests it finds, as the design does. A test therefore drains the
bus before it ends rather than leave a request behind.

Weights are loaded into bank 1 while bank 0 is active, a swap is armed, and
the senders start at BX 3480 so that the first alignment puts the schedule
just before the orbit wrap and the swap happens within a hundred crossings.
A shadow-bank write that meets a swap gets exactly one expected response,
from the bank roles of its pass cycle.

Writes to registers that crossings sample at read-out (``MODE``,
``OUT_LANES``) are issued in the cycle after a read-out with all channels
driven at once, so the response normally comes before the next read-out.
Thresholds, the prescaler and calibration values are changed in a bypass
mode, where the trigger counters do not move.

Every run prints the check counts as ``N passed, N failed`` and then
``RESULT: PASS`` or ``RESULT: FAIL``, and exits nonzero on failure. A failing
RTL assertion stops a run without its ``RESULT:`` line, and the runner counts
such a run as failed.

The bus, weight image and scenario helpers (``write_reg``, ``config_write``,
``load_image``, ``bring_up`` and the others) are static methods of a class
``helpers`` inside ``tb_top``, and module tasks of the same names and
arguments call them, so tests are written against the module tasks. We keep
the bodies in the class because Verilator inlines a module task at every
call, which makes the initial process one very large coroutine, while a class
method is compiled once.

A helper must not wait on a member of an AXI operation (``wait (op.done)``)
inside the class. Verilator turns such a wait into a dynamic trigger, which
is resumed before a process waiting in ``drain_axi``, and the bus traffic of
concurrent processes then comes in a different order. ``wait_op`` waits on
the module counter ``completions`` instead, which a nonblocking assignment
moves whenever an operation completes or a reset drops it, so that a process
in ``drain_axi`` still resumes first and the bus order stays that of the
module tasks.

Checks written from the interface specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``op_`` runs add a frame checker (``op_frames.svh``) that does not use
the model. It computes the calibrated energies from the senders' raw words
and the register values the run wrote, and checks the layout, header and
CRC-16 of every frame, the encoder payload (latent count, score, exponent and
energy sum), the hit map and energies of zero suppression, the top-12 order,
short frames and the trigger port.

The configuration runs write calibration and trigger registers while crossings
are in flight, with the write handshakes on every phase of the period. Each of
these registers applies to whole crossings, or for pedestals and gains to whole
channel words, from the point that the interface specification names, and the
model follows the same rules from the pass cycle of each write. The scoreboard
therefore compares every frame and the trigger port with the model, right after
a write as anywhere else. The frame checker keeps a looser check, in which a
frame must take one value of each register, old or new, and the new one at the
latest 130 cycles after the write.

In the second half of each run one lane is placed 22 to 38 cycles after the
others, never a whole number of periods, and pedestals and gains of a channel
on an early lane and on the late lane are written on every phase. A crossing's
words then pass calibration in cycles far apart, and the writes fall on both
sides of each channel's own sampling cycle.

.. list-table::
   :header-rows: 1

   * - Run
     - Modes
     - Registers written
     - Writes
   * - ``top.op_config_flight``
     - encoder
     - ``THR_HI``, ``THR_LO``, ``PRESCALE``, ``QOFFSET``, ``PED``, ``GAIN``
     - 150
   * - ``top.op_config_flight_bypass``
     - zero suppression, top-12
     - ``PED``, ``GAIN``
     - 160
   * - ``top.op_zs_thr_flight``
     - zero suppression
     - ``ZS_THR``, ``PED``, ``GAIN``
     - 100
   * - ``top.op_lock_flight``
     - encoder
     - ``LOCK_GOOD``, ``LOCK_BAD``, landed one cycle before, at and after the
       frame verdict they decide, with spoiled frames, word slips and
       link-resets
     - 36

A write here means one landing of one to three registers, and its change
window lasts until 130 cycles after its response. Every run prints how many
frames it compared with the model in change windows and fails with fewer
than ten per write (at least 13 frames start in each window). The encoder run
reads ``CNT_HI`` and ``CNT_LO`` before its ``PRESCALE`` writes and at its
end, and both must equal the model's counts. ``CNT_HI`` must also equal the
high bits that the frames carried. ``CNT_LO`` counts every crossing at or
above ``THR_LO``, selected or not, so it must equal the low bits before the
``PRESCALE`` writes and be at least their number after them.

``op_trigger_move`` lands the trigger and zero-suppression thresholds around
schedule moves, where the comparison cycle of the last crossing before a move
can shift. The lanes are placed 1, 3, 9, 10, 25 and 49 cycles apart, and
resyncs move the schedule back and forth. In every move to a later schedule by
1, 3 or 9 cycles and every move to an earlier one by 1, 10, 25 or 49 cycles,
one write is posted in the first cycles of the move and another so that it
takes effect within ten cycles of the comparison of the last crossing before
the move (for ``ZS_THR``, of the sampling cycle of the first crossing after
it). Six rounds write ``THR_HI`` or ``THR_LO`` with ``PRESCALE`` at 1, four
write ``PRESCALE`` between 1 and 2 with ``THR_LO`` at 0, and four write
``ZS_THR`` in zero suppression, 98 moves in all. The scoreboard compares the
frames and the trigger port with the model as above. A new threshold is taken
from recent scores on the other side of the old one, and the run counts the
crossings on either side of each write's first cycle in effect whose trigger
bit or hit map differs between the two values. It fails with fewer than 60
such trigger bits, 10 of them on the last crossing before a move, or fewer
than 10 such hit maps.

``op_back_to_back`` writes ``MODE`` and ``OUT_LANES`` two or three cycles
apart, also during schedule moves.

The ``sc_`` runs check slow control against the same document: the response
and read data of all 16,384 word addresses (``sc_map``), the holding
registers and the queues of four (``sc_holding``, ``sc_queues``), the
response order with BREADY or RREADY held low (``sc_order``,
``sc_same_address``), counter clears (``sc_counters``), the timing registers
at the pass cycle of a read (``sc_timing``), uncorrectable bank words with
the staged rebuild (``sc_uncorrectable``, which flips stored bits by
hierarchical reference) and bank accesses during the init (``sc_init``).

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

The top-level runs are listed below without their ``top.`` prefix.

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
   * - ``reset_new_bx``
     - Three resets in mid-frame, after which the lanes start again at another
       first BX (after a full bring-up, on the reset configuration and after a
       link-reset), with every lane header checked against the new start
   * - ``link_reset``
     - Resync, link-reset, both in one period and orbit-zero in mid-traffic
   * - ``out_lanes``
     - Every mode with every output lane count, then lane count and mode
       changes every few crossings
   * - ``thresholds``
     - A weight image with a known constant score, high and low thresholds
       one below, at and one above it, and prescaler values 0, 1, 2, 3 and 7
   * - ``prescale``
     - ``THR_LO`` at 0, so that every low bit shows the selection, and
       ``PRESCALE`` lowered in zero suppression from 7, 9 and 16 to values
       below, at and above the running count, and to 0 and 1, once while the
       trigger is still clocked in the drain and once after it is gated. A
       watcher in the testbench checks every encoder frame against the
       prescaler rule as well as the model
   * - ``saturate``
     - All channels at 0xFFFF with maximum gain, at several exponent offsets,
       in every mode
   * - ``lanes_spread``
     - Lanes spread over the whole window with CRC errors, lost words and
       word slips on lanes that are not the latest, then the link counters
   * - ``lane_slots`` on 64/16, 48/12 and 32/8
     - Eight rounds through the three modes. The latest lane rotates, and
       every other lane gets an offset of its own, one to four crossings from
       the read point and mostly on the edge of a distance, with one lane
       outside the window in two rounds. ``OFFSET`` and ``L_STATUS`` are
       checked against the placement. In most rounds each lane carries its
       own energy range, so a lane read in another lane's turn changes the
       frame. CRC errors and lost words (header and CRC word included) go to
       one lane at a time, every lane loses lock through a run of bad frames
       and locks again, and every lane is disabled in turn. In two rounds an
       orbit-zero sends the schedule back eight crossings onto slots that
       still hold frames of the same BX, already read in their own periods,
       and all lanes must be flagged in those eight frames. Every lane must
       have been at every distance from 0 to 4 and flagged alone in at least
       two frames per round, and at least 50 frames per round must carry no
       lane error
   * - ``registers``
     - Reset values, random strobes, read-only and reserved values, DECERR
       holes and upper address bits, then full queues of concurrent reads and
       writes with back-pressure
   * - ``registers_modes`` on 64/16 and 32/8
     - Every register of the map and one hole per region, in zero
       suppression, top-12 and encoder mode. In each mode, after the drain,
       ``CLK_EN`` is set to all ones and then to each setting that clears the
       bit of an idle unit (bypass in encoder mode, encoder, trigger and both
       in the bypass modes). Calibration (bit 0) and deskew (bit 1) are
       cleared in every mode too, with ``LANE_EN`` at 0 so that no lane frame
       is used. Each setting writes a random pattern to every writable
       register and a shadow-bank word, reads everything back, and repeats
       with the complement. Every response and read is checked against the
       model. Then the saved calibration, thresholds and ``SCRUB`` return,
       and 200 encoder crossings must match the model
   * - ``swap_race``
     - Single shadow-bank writes with empty queues whose pass cycles are
       C-28, C-1 and C, and D and D+1 at the end of draining, then bursts of
       24 writes, one posted per cycle, across the cutoff with the weight
       store queue full. Encoder mode and zero suppression with the encoder
       clock off, with D = C+43 in both. Then a read-back of both banks
   * - ``weights_mixed``
     - Random reads and partial writes to both banks with back-pressure,
       including the active bank, then a read-back
   * - ``weights_slices`` on 64/16 and 32/8
     - Every mapped word of both banks written and read back slice against
       slice, with data that differs in every bank, slice, word and half. In
       encoder mode the shadow bank is written twice, and in zero suppression
       and top-12 each bank in turn across a swap. Each word is read back
       while the writes of the slices after it are in flight, with reads of
       the active bank and refused writes to it in between, and back-to-back
       reads go to different slices of one bank or of both. In encoder mode
       every mapped half of the active bank is also read from the array's own
       read, at 5% and 100% occupancy on one bank and 30% on the other, with
       four reads in flight and shadow-bank reads, unmapped words, ``SCRATCH``
       reads and refused writes between them. Every response is checked
       against the data the test wrote and against the model, and the
       correction and detection counters must stay at zero. The run fails if
       it never has four captured reads in flight, two back-to-back reads of
       different slices or a read that meets a write to another slice of its
       word index
   * - ``resync_reload``
     - Resync and link-reset while the shadow bank is being reloaded, then a
       read-back, a swap and traffic on the new weights
   * - ``weights_read_swap``
     - Bursts of active-bank reads, one per cycle, starting 20 to 11 cycles
       before a swap cutoff, in four swaps. The lanes restart near the orbit
       wrap before each swap, as in ``swap_race``.
   * - ``weights_read_swap_wrap``
     - The same reads with the lanes running and the swap taken at the
       natural orbit wrap, without a schedule move (``+natural_wrap``)
   * - ``weights_read_bypass``
     - Active-bank reads before and after a change from encoder to
       zero-suppression or top-12 mode, until well after the array has
       stopped reading, six times
   * - ``weights_scrub_write`` on 64/16 and 32/8
     - One bit flipped in a stored shadow-bank word, then a write to that word
       timed around the scrubber's visit, 24 times with both orders, then the
       word and the correction counters read back
   * - ``weights_hidden`` on 64/16 and 64/8
     - Weights and biases that make hidden value 3 zero in some crossings
       while its row partner, hidden value 11, stays at 57, once with every
       other hidden value nonzero and once with most rows zero in both halves
   * - ``moves_<d>`` on 64/16, 48/12 and 32/8
     - One lane placed d cycles after all others (d = 1, 9, 10, 25, 39, 49). In
       every mode and at two, three and four output lanes, the lane is
       disabled and a resync moves the read point d cycles earlier, then it
       is enabled and a resync moves it d cycles later. The same pair follows
       once with link-resets, then the counters are read.
   * - ``clears`` on 64/16, 48/12 and 32/8
     - A resync, a link-reset and both in one period on a random phase in
       mid-traffic, in every mode and at every output lane count
   * - ``deskew_repeat`` on 64/16 and 32/8
     - Lane 0 placed 25 to 38 cycles before the latest lane, so that its
       frames wait up to four periods for their read-out, one alignment per
       distance. Behind a good frame of an even BX b, the next frame arrives
       with header bit 0 flipped, so that it reads b and fails its CRC. Then
       frame b itself arrives with that flip, so that it reads b+1, followed
       by a good b+1. Then each later frame of lane 0 whose header still falls
       in the period of b or earlier is sent as b with a correct CRC, the last
       ones with their CRC word after phase 9. With lane 0 0, 8, 14 and 20
       cycles early, frame b is sent as b+2, and the true b+2 follows with a
       bad CRC, with a lost word or good. The lane error masks of the frames
       around b are checked against the case, and every frame against the
       model
   * - ``deskew_clear_repeat`` on 64/16 and 32/8
     - Lane 0 placed 16 to 20, 26 to 30 and 36 to 39 cycles before the latest
       lane, one alignment per distance, in the three modes in turn. Lane 0
       sends a good frame b and then, in place of b+1, a second good frame of
       b. A resync takes effect at the period start R of crossing b, b-1 or
       b-2, so that the second frame's CRC word arrives from R-1 to R+3 and
       the first one's ten cycles earlier. Lane 0 must be used for b when that
       word arrives at R or later and flagged when it arrives at R-1, and it
       is flagged for b+1 in every case. Every frame is compared with the
       model
   * - ``deskew_short_slot`` on 64/16 and 32/8
     - One lane placed 1, 9, 10, 25, 39 or 49 cycles behind the others
       carries the schedule and is disabled before a resync, timed so that
       the move to the earlier schedule ends its short periods with BX 7. The
       frames of BX 7 then arrive after its short period. An orbit-zero sent
       before the move turns the first full period after it into BX 0, and the
       senders also follow 7 with 0, so the full period of BX 7 eight periods
       later reads the slot of the short one. In one round per distance the
       second frames of BX 0 to 6 fail their CRC on every lane (``LOCK_BAD``
       15 keeps the lanes locked). The run works in zero suppression on four
       output lanes with gains of 256, zero pedestals and ``ZS_THR`` 0, so
       the payload of the second BX 7 is also checked against the energies
       that the senders sent for it, and every frame is compared with the
       model
   * - ``align_dead_lane`` on 64/16 and 32/8
     - ``LOCK_GOOD`` 1 and ``LOCK_BAD`` 8. Every lane slips one word earlier,
       just before a resync or once the first good frame of a resync's or a
       link-reset's measurement is in, twice each, so that no lane delivers
       frame B and every lane loses lock. The latest lane stops sending for
       good, 30 cycles after the resync or at the slip after the link-reset.
       Global ``STATUS`` must read aligned within 1,500 cycles of the
       command, and the dead lane must read offset 255 and out of the window
   * - ``align_lane_en`` on 64/16 and 32/8
     - Lane 3 two cycles after the latest other lane, and phase 9 on lane 3
       before each round. A ``LANE_EN`` write clears lane 3 after the first
       good frame of a resync's or a link-reset's measurement, clears it and
       sets it again before its frame B, or sets it after a resync that found
       it clear. Phase 9 must fall on the latest enabled lane (checked by the
       latency of every frame) and lane 3 must read offset 255 and out of the
       window. In a fifth round lane 0 is cleared after its own frame B and
       must keep its offset. In a sixth every lane is cleared once the first
       good frame is in and set again 30 cycles later, and the alignment
       must run again on every lane
   * - ``align_resync_end`` on 64/16 and 32/8
     - With the latest lane disabled, a resync moves the schedule one cycle
       earlier, and a second resync takes effect two cycles after the latest
       CRC word of the first measurement's frame B (its request is still made
       and applied) or eight cycles before it (the measurement is given up),
       twice each. ``a_req_position`` must hold, aligned is read until it
       shows 1, and ``ALIGNS`` must count exactly one move
   * - ``align_restart_edge`` on 64/16 and 32/8
     - Lane 0 alone aligns first, so that a resync takes its frame at R-1 as
       the first good frame, and the last lane is placed so that its frame B
       has its CRC word 100, 101 or 102 cycles after that frame's, twice
       each. Frame B has a bad CRC on every other lane. At 100 and 101 the
       last lane must read offset 0 and every other lane 255. At 102 the
       measurement must start again at the verdict of the frame in that
       cycle, once on lane 1 (two cycles after lane 0), after which every
       lane but the last joins, and once on the last lane's frame B itself,
       after which lane 0 has sent the new frame B too early and is left out
       as well. Offsets and ``L_STATUS`` are checked against the rules, and
       global ``STATUS`` is read in every cycle around the request
   * - ``align_window_edge`` on 64/16 and 32/8
     - The same start, with the last lane's frame B 50 or 51 cycles after lane
       0's and the other lanes 1 to 40 cycles after lane 0, three times each.
       At 50 the last lane must join and take phase 9 (checked by the latency
       of every frame), and at 51 it must read offset 255 and out of the
       window while phase 9 falls on the latest other lane
   * - ``align_enable_edge`` on 64/16 and 32/8
     - The last lane two cycles after the next one and 20 to 32 cycles after
       lane 0. A ``LANE_EN`` write is in effect from two cycles before to two
       cycles after the verdict V of a lane's frame B, in turn clearing the
       last lane, clearing lane 0, and setting lane 0 after a resync that
       found it clear. A lane cleared by V must read offset 255, one cleared
       at V+1 or later keeps its offset, and the lane set again must read 255
       in every case. The run fails if a write misses its cycle, and global
       ``STATUS`` is read in every cycle from eight cycles before to eight
       cycles after the write takes effect
   * - ``cov_fast_commands``
     - In each mode in turn, an orbit-zero followed by a resync, a link-reset
       and a bank-swap command, each with traffic after it
   * - ``mode_phase`` on 64/16 and 32/8
     - About 3,000 crossings of shower, noise and pile-up data at 5, 30 and
       100% occupancy, with MODE, OUT_LANES, CLK_EN and LANE_EN writes each
       landing at every one of the ten cycles of a crossing, trigger
       thresholds switched under traffic, shadow-bank writes and two swaps
       after full shadow images, then both banks and the counters read back
   * - ``sparse`` on 64/16 and 32/8
     - 1,000 encoder crossings in which each channel has a nonzero activation
       with a probability of 5%, then 200 crossings with one lone nonzero
       channel among channels 0 to 7 (every fifth crossing empty), bit-exact
       against the model
   * - ``swap_move`` on 64/16 and 32/8
     - A swap between two different random images, with one lane d cycles
       behind the others and left out of the schedule until a resync near the
       orbit wrap. The resync is timed so that the move to the later schedule
       is applied at the end of the first period on the new bank, which puts
       d added cycles right behind it, for d = 1 to 9, and in one more round
       (d = 9) one period later. Every round reads the weight store STATUS
       with pass cycles C, C+1 and D-2 to D+2 and writes the old bank twice,
       passed in D and D+2 or in D-1 and D+1, where D is C+43 plus the added
       cycles before it. A round fails when the model's move, its release or
       a pass cycle is not where it was aimed
   * - ``swap_clock_on`` on 64/16 and 32/8
     - A swap taken in zero suppression or top-12 with ``CLK_EN`` bit 2
       clear, and a write that sets the bit passed in C+1, C+5, C+10, C+14,
       C+15 or C+16 (one round each). STATUS reads and old-bank writes are
       placed as in ``swap_move``, and draining must end at C+43 as in
       encoder mode
   * - ``swap_window`` on 64/16 and 32/8
     - Moves between a cutoff and its release, on two different random
       images that swap roles in every round: nine added cycles starting in
       each period of the drain, earlier moves whose short periods start
       inside the drain, and two resyncs in a row. Each case runs twice, so
       that an old-bank write is passed in D in one round and in D+1 in the
       other
   * - ``swap_window_mode`` on 64/16 and 32/8
     - MODE writes that start the encoder clock in each cycle from C+1 to
       C+16 (into encoder mode from a bypass mode past the drain) and that
       stop it there (out of encoder mode 102 cycles earlier, so that the
       drain ends there), two rounds for each cycle as in ``swap_window``
   * - ``swap_window_clock`` on 64/16 and 32/8
     - The same with ``CLK_EN`` bit 2, set in encoder mode and cleared in a
       bypass mode entered late enough that the drain of the mode change
       still clocks the encoder
   * - ``swap_orbit_zero``
     - Three orbit wraps in a row with the schedule running, each with a
       fresh image in the shadow bank, a swap armed by ``SWAP`` and an
       orbit-zero 1, 8 or 4 cycles before the cutoff. The weight store
       STATUS read in C+60 must show the new bank active with nothing
       pending, and ``OZ_MISS`` must stay 0
   * - ``swap_command_cutoff``
     - Nothing armed and one bank-swap command in C+k, for k from -12 to +1,
       each from a fresh reset with an image in bank 1. The weight store
       STATUS read in C+60 must show the swap at C for every k up to 0 and a
       swap pending for k = +1. For k up to -5 a read passed in C must show
       the old roles, with the swap pending only for a command that took
       effect at the start of the cutoff's period (k of -10 or less)
   * - ``swap_resync_matching``
     - A swap armed by ``SWAP`` and a resync 69, 65 or 60 cycles before the
       cutoff, each from a fresh reset, with the lanes where they were. The
       alignment's request then matches the running schedule in the cutoff's
       period, which is no move, so the weight store STATUS read in C+60
       must show the swap at C
   * - ``reset_sync_late``, ``reset_sync_early``
     - One reset synchronizer released one edge after the other two, or one
       edge before them, once for each copy. The late copy's first stage is
       forced to 0 across the first edge after ``rst_n`` rises, and the early
       copy's is forced to 1 as ``rst_n`` rises. Every upset counter must
       read 0 right after the release and again after a random configuration,
       a weight swap and 100 crossings of traffic, whose frames are compared
       with the model

In ``registers_modes`` a write whose effect on the frames would depend on
the exact cycle it lands in is left out or shaped. ``MODE``, ``OUT_LANES``,
``LANE_EN`` and ``CLK_EN`` get the pattern only outside their fields.
Pedestals and gains are written only while the lanes are disabled, ``ZS_THR``
in zero suppression and ``QOFFSET`` in encoder mode likewise. The two trigger
thresholds get bit 19 as the inverse of bit 18. Both the pattern and its
complement then lie above the largest score (16 x 128^2), and no trigger bit
or count depends on when they land. ``SWAP`` is written without byte 0, which
arms no swap. Before the saved values return, ``PRESCALE`` is set to 1 for
three encoder crossings, which brings the selection counter of the design and
of the model back to 0 after pattern writes that may have reached them a
crossing apart.

The pattern generator's 5% occupancy gives 5% of channels a small nonzero
energy, and most of those energies fall below their pedestals and do not
reach the array. ``sparse`` therefore sets the pedestals (20 to 80), gains
and ``QOFFSET`` in a bypass mode and builds each crossing itself. A hit
channel gets 1,500 to 4,000 counts above its pedestal, and a quiet channel
gets zero or a value at or below its pedestal. About half of the quiet
channels still carry a nonzero energy. The testbench computes each activation
with the formulas of the specification and fails the run when the share of
nonzero activations is outside 2.5% to 7.5%. With about three hits in 64
channels, most layer-one operand cycles are all zero, and about one crossing
in 27 is empty (one in 5 in the 32/8 build). The lone channel sits in the
first layer-one cycle, and its product is followed by seven all-zero cycles
(three in the 32/8 build). The run prints
the share of nonzero activations and the longest run of all-zero operand
cycles, which must span at least two crossings.

In ``mode_phase`` most writes are aimed with empty queues, so that the
later of their AW and W handshakes falls on each phase of the crossing in
turn, and the frames show whether the crossing read out at H+3 took the new
value. About one in four MODE and OUT_LANES writes instead waits behind one to
three scratch or shadow-bank writes while BREADY is held low for 2 to 12
cycles, which moves its pass cycle. The run prints how many cycles after the
handshake these writes were passed. The frames are compared with the single
model in both cases.

``swap_cutoff`` reads the three STATUS registers in every cycle from C-15 to
C+65 around each cutoff, one read at a time in some rounds (pass cycle one
after the AR handshake) and up to three in flight in the others. Every read
is compared with the model at its pass cycle. Two of the rounds run with the
encoder clock off, where draining still ends at C+43.

``swap_bypass`` (64/16 and 32/8, ``swap_cutoff`` with ``+bypass``) covers a
swap whose first crossings on the new bank are not encoder crossings. Each of
its 12 rounds resets the links, arms a swap, changes to a bypass mode zero to
two crossings before the cutoff and returns to encoder mode one to six
crossings after it. One shadow-bank write is passed in D, which must end in
SLVERR, or in D+1, which must end in OKAY, and every frame is compared with
the model.

The ``swap_window`` runs check the release rule where the schedule or the
encoder clock changes between C and D. Each round plans its STATUS reads and
old-bank writes around the release that it expects from its moves, and fails
when the model's release differs. For example, an earlier move by 25 whose four
short periods start in C+31 and whose seven added cycles follow them gives D =
C+58. Both banks hold random images, and a crossing that takes the wrong bank
shows in its frame. Every crossing up to the cutoff's own must use the old
bank, including one that a MODE or ``CLK_EN`` write in C+1 to C+5 turns into an
encoder crossing after the cutoff.

In ``swap_window_clock`` the encoder runs in encoder mode with ``CLK_EN`` bit
2 clear until the write. The frames of the encoder crossings read out before
the bit is set are not defined. The testbench compares only their header
words, except the weight and truncation flags, and checks their CRC against
the words sent. The run sets ``PRESCALE`` to 1 first, so that the trigger
selection cannot depend on these crossings, and clears ``CNT_HI`` and
``CNT_LO`` before the counters are read.

A second alignment cannot move the schedule before the release. A resync
sent in the window takes effect only at the first full period on the new
schedule, C+12 or later, and its request reaches the timing unit at least 52
cycles after that, while the first move has added as many cycles to D as to
that period. The round with two resyncs therefore checks that its second
move, which comes after D, leaves D alone.

Decoder properties
------------------

The slow-control decoder is proved in SymbiYosys at queue depth two with free
master and child inputs (``make formal``, tasks in ``formal/axil/``). The
formal harness follows one request per direction, chosen by a free input at
its acceptance, and counts the requests ahead of it for its child. Each
property is proved unbounded by k-induction at depth 6, and a cover task
reaches every checked event within 14 cycles.

The proofs do not contain the real clock gate. The decoder keeps its state in
triplicated registers, and those of three bits or more sit behind a
``sae_clock_gate``, whose derived clock cannot be read in the single-clock
flow. The multiclock flow cannot be used either, because the latch path
closes a structural loop through the gated flops and the harness assumes
inputs that change only at clock edges. The tasks therefore read
``formal/axil/sae_clock_gate_model.sv`` in place of the RTL gate. This
stand-in passes the clock through and ignores the enable. A quiet triplicated
register reloads its voted value, which equals every copy, so the register
contents are the same as with the real gate.

As a result, the proofs show that the decoder is correct when its registers
are clocked in every cycle. They do not show that a gate opens on every write
and every mismatch of its register (``we || mismatch``), and a fault in that
enable or in the gate would pass them. That part is checked in simulation
only, on the real gate: ``a_write`` in ``sae_tmr_reg`` requires a write to
appear at the output in the next cycle, ``a_refresh`` requires the copies to
agree one cycle after a mismatch, and both run in every Verilator run, as
does the checker below.

The same properties also run as concurrent SVA in every Verilator run that
contains the decoder. ``dv/axil/sae_axil_checker.sv`` holds the checker
module and a ``bind`` into ``sae_axil_decoder``. The file is listed only in
the testbench file lists, so the checker runs in ``unit.axil`` (queue depth
four), ``unit.axil_depth2`` and every top-level run, and is never synthesized. Instead of following one request, the
checker gives each accepted request the next tag of its direction (a read at
its AR handshake, a write when its address and data pair is complete) and
keeps an entry per tag with its child, payload and progress. A request or an
answer on a child port belongs to the oldest entry of that child still
waiting for it, and an upstream response belongs to the entry at the answer
tag, which advances by one per response. For example, with a slow weight-bank
read at tag 5 and a fast global read at tag 6, an R beat that carries the
global answer while the answer tag is 5 fails ``a_r_order``.

.. list-table::
   :header-rows: 1

   * - Property
     - Formal task
     - Checker assertions
   * - Every read goes to its own child with its address and is answered with
       that child's answer, in acceptance order. ARREADY is low exactly when
       the queue holds its depth.
     - ``order_rd``
     - ``a_rd_req_owned``, ``a_rd_req_payload``, ``a_rd_rsp_owned``,
       ``a_r_order``, ``a_r_outstanding``, ``a_ar_ready_depth``
   * - Every write pair goes to its own child with its address, data and
       strobes and is answered in pair order. AW and W are not accepted again
       while one is waiting for its partner, and at most a queue depth of
       pairs is outstanding.
     - ``order_wr``
     - ``a_wr_req_owned``, ``a_wr_req_payload``, ``a_wr_rsp_owned``,
       ``a_b_order``, ``a_b_outstanding``, ``a_aw_single``, ``a_w_single``,
       ``a_wr_depth``
   * - A request with an upper address bit set or outside every region never
       reaches a child and is answered DECERR (read data zero) in its own
       queue position.
     - ``decerr``
     - ``a_r_decerr``, ``a_b_decerr``, with the ``*_owned`` assertions
   * - Responses and child requests are stable under back-pressure, child
       handshakes are one-hot, and no READY is high in reset.
     - ``stable``
     - In the RTL: ``a_r_stable``, ``a_b_stable``, ``a_ready_in_reset`` in
       ``sae_axil_decoder``, and ``a_req_stable``, ``a_out_stable``,
       ``a_req_onehot``, ``a_rsp_onehot``, ``a_no_ready_in_reset`` in
       ``sae_axil_queue``

The checker takes the child of an address from ``csr_decode`` in ``sae_pkg``,
as the formal harness does. The region map itself is checked by the unit
testbench against its own table. Each assertion is a plain expression or a
single ``|->``, because Verilator accepts the sequence operators ``or``,
``within`` and ``[->N]`` without checking them.

``make formal`` also proves mutant M02 equivalent to the design
(``formal/mutants/m02.sby``). The task writes the mutated
``sae_axil_queue.sv`` from the row of the mutant table into its work folder,
and ``formal/mutants/mutant_copy.sh`` fails when the line no longer holds the
row's old text. Yosys builds a miter of the decoder at queue depth four and the
same decoder with that copy, with every register of both exposed as an output.
ABC PDR then proves in about 10 s that every output and every register of the
two are equal in every cycle from reset, with all inputs free and the three
reset inputs following ``rst_n`` as in the other tasks.

``make formal`` also proves mutant M41 equivalent to the design
(``formal/mutants/m41.sby``). The mutant runs the level loop of the
maintenance read pick to ``l <= SLICE_W``, which adds a level with no nodes,
because ``LEAVES >> (SLICE_W + 1)`` is zero. The pick is purely
combinational, so the task builds a combinational miter of
``sae_weight_maint_pick`` and its mutant, and ABC PDR proves that the picked
words are equal for every input. M41 is waived like M02.

Upset injection
---------------

The upset runs flip single bits of design state while the scoreboard keeps
comparing every port with the model, which is not told about flips. They
use a separate build, ``top.upset_64_16``, which adds ``--vpi``,
``dv/upset/upset.vlt`` and a generated list of public datapath flops to the
normal top-level build. The RTL has no injection port or switch.

Targets
~~~~~~~

``dv/upset/gen_targets.py`` runs ``verilator --json-only`` on ``sae_top`` when
the build starts and walks the elaborated instance tree. A register added later
is therefore picked up without editing any list. It writes
``upset_targets.txt`` (class and path of every target) and
``upset_datapath.vlt`` into the build directory. A triplicated register counts
as configuration when its instance name is one of the RW registers of the
register map (``u_mode``, ``u_gain``, ``u_scrub`` and so on), and as control
state otherwise. The elaboration defines ``SYNTHESIS``, which leaves out flops
that only feed assertions. Untriplicated flops outside the datapath units are
classed by the module that holds them, and a flop that falls in no class stops
the script, so that new unprotected state cannot go without upsets unnoticed.
The register inside a ``sae_gated_reg`` counts as state of the module around
it.

The upset build runs the script before it compiles, and every upset run
prints the number of targets in each class.

.. list-table:: Target classes
   :header-rows: 1

   * - Class
     - What is flipped
   * - weight
     - A codeword bit (data or check) of a mapped word of either bank
   * - config
     - One copy of a triplicated configuration register
   * - control
     - One copy of any other ``sae_tmr_reg``: timing, alignment, lane lock,
       decoder holding registers and queues, tags, swap, refresh and scrub
       state, maintenance pipeline, init engine, counters
   * - reset
     - ``stage1`` or ``stage2`` of one of the three ``sae_reset_sync``
   * - gate
     - One of the three enable latches of any ``sae_clock_gate``, or the
       hold flop of a ``sae_unit_gate`` in a unit without a class of its own
   * - datapath
     - A flop of the deskew, quantization, encoder, requantization, trigger,
       bypass or formatter unit outside the common cells, including the
       deskew and formatter register files. A ``sae_gated_reg`` counts as
       one target.
   * - calib
     - A pedestal, gain or product stage of one calibration lane, or the hold
       flop of one of the unit's two gates
   * - link
     - The input word, valid flag, CRC accumulator, stage B word or beat
       energy of one link lane
   * - port
     - A weight or bias data word of the array port
   * - writeback
     - A write-back codeword of the array port
   * - maint
     - The raw, fixed or written codeword of the maintenance pipeline
   * - hold
     - The response payload of a register slave (``rd_hold``, ``wr_hold``,
       and the read data of the weight store's queue). The default build has
       none, because these registers are triplicated and listed as control.
   * - response
     - Any flop or register copy inside a ``sae_csr_slave``, the weight
       store's ``sae_weight_csr`` or the decoder's two ``sae_axil_queue``
       instances that is already listed as hold or control (the slaves' hold
       registers and pending flags, the weight store's queue entries and
       rings, and the decoder's slots, queue state and output registers).
       These targets are listed a second time under this class and leave the
       campaign's draw unchanged.

The response class is chosen by the module that holds a flop, not by its
name. A copy of a triplicated hold register added later inside one of these
modules is therefore picked up without editing the script.

``dv/upset/sae_upset_vpi.c`` resolves every path with ``vpi_handle_by_name``
when the run starts, and a path that does not resolve fails the run. A flip
reads the variable, inverts one bit, writes it back with ``vpi_put_value``
and reads it again, and a flip that does not read back fails the run. Flips
land 1.1 ns after the falling edge, after the testbench has sampled and
before the next rising edge, so a flop's next state sees the flipped value
and a latch holds it through the high phase. A build without ``--vpi`` links
stubs that fail every upset run.

We use VPI rather than ``force`` and ``release``, because ``force`` needs
every target path written into the testbench at compile time, which the
generated list avoids.

Campaign
~~~~~~~~

``top.upset`` and ``top.upset_full`` load random weights and swap as the other
runs do, then run two processes side by side. The injector waits a random
eighth to a quarter of the flip interval, flips a random bit of a random target
of one class, waits out the interval and then reads the counters. The first
five flips take each class once in shuffled order, and later flips draw the
class at random. For configuration, control state and gates a unit is drawn
first and then a target in it, so that small units such as requantization get
flips too. Meanwhile the scenario changes the mode, the output lane count or
the lane enables every 40 to 150 crossings, switches between noise, shower,
pile-up, saturating and mixed patterns at 5%, 30% and 100% occupancy, and about
once per orbit loads the shadow bank over AXI and arms a swap. No weight flip
goes into a bank while it is being loaded, because a write-back of the load
could overwrite the flipped word before any read had seen it.

Each checkpoint compares the counters with the flips so far:

* ``CORR0`` and ``CORR1`` must equal the number of weight flips into banks 0
  and 1, and ``DED0`` and ``DED1`` must be zero. The interval leaves at least
  three quarters of it, over 100 crossings, between a flip and its check, so
  every flipped word has been refreshed or scrubbed.
* Each unit's upset counter must equal the number of configuration and
  control flips into that unit, because a flipped copy disagrees with the
  other two for exactly one cycle.
* A reset flip resets one copy of every triplicated register. The counters
  after it are taken as read, and the run prints how many units moved.

At the end both banks are read back against the model. A class without a
flip, a run that never set each mode and each lane count, never changed the
lane enables or saw no swap, or fewer latency checks than crossings fails the
run. Disabled lanes keep sending, and the latency reference stays the set of
lanes that were aligned.

``top.upset_full`` is also the 100,000-crossing latency run: every frame after
the alignment is checked against L = 62 while the mode, the lane count, the
lane enables, the patterns and the active bank change.

Datapath upsets
~~~~~~~~~~~~~~~

``top.upset_datapath`` flips one datapath flop every 30 crossings, taking the
seven units in turn and changing the mode every 21 flips so that the array
and the bypass both carry data. The scoreboard excuses the first frame (or
trigger port word) that differs within L + 74 = 136 cycles of a flip, as the
specification allows for the crossing that held the flop, and compares every
other frame and trigger word as usual. A second differing frame after one
flip, or any difference outside a frame, fails the run. The run prints the
flips and the excused frames per unit.

``top.upset_readahead`` runs the same scenario in encoder mode with 60 flips
aimed by ``+sites`` at the registers that hold one crossing's data between
layer one and layer two: the bias read-ahead rows and their weight flags, the
requantization stages and the hidden buffer, ten flips per group. A site is a
name prefix, in which ``*`` stands for any run of characters, so that
``u_dut.u_requant.g_lane[*].u_lane.g_live`` picks the live flags of all sixteen
lanes. A flip under a requantization stage gate or a hidden-buffer write gate
is sampled by the register's hold check only at that gate's next edge, so the
assertions stay off for two crossings after it.

A flop is flipped only while the root gate of its unit is open, and in the
bypass unit's top-12 tree and zero suppression also the second-level gate
above them (``u_gate_top``, ``u_gate_zero_sup``). The flip is skipped when
the gate stays shut for 1,000 cycles. A flop under a shut gate keeps its
flip until the gate opens again, and the hold check of a gated register
would then report it long after the assertion window. The other
second-level gates (the array tree, the deskew words) are not waited for.

A flipped ``valid`` or ``last`` flag in the top-12 sort and merge tree
(``u_sort8`` and ``g_level[*].u_merge``) makes ``a_top_ready`` fire when the
crossing reaches the root, because the triplicated booking and the tree then
disagree on when the list is ready. That is the crossing in flight, which the
specification lets differ, so after a tree flip the assertions stay off for
the whole window of L + 74 = 136 cycles instead of two edges.
``top.upset_bypass_tree`` puts 20 flips (40 in ``top.upset_bypass_tree_long``)
into the tree in top-12 mode, every other one into a flag.

Unprotected flops outside the datapath
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some flops outside the datapath units are neither triplicated nor covered by
SECDED. For each class we take the allowed effect of one flip from the
radiation part of the specification and check that. Note that the
specification's list of datapath flops names neither the calibration pipeline
nor the link lanes. We hold them to the datapath rule anyway, since they
carry nothing but crossing data.

.. list-table::
   :header-rows: 1

   * - Class
     - Allowed effect of one flip
     - Run
   * - calib, link, port
     - These flops carry crossing data, so the datapath rule applies. The
       crossing in flight may differ, and nothing else. A link lane flip may
       also count one CRC error on its own lane, as a wrong word on the wire
       would. No other link counter may move.
     - ``top.upset_stream``
   * - writeback
     - A flip between the load of the codeword and its write leaves one wrong
       bit in the stored word. SECDED must correct it and count it once in
       ``CORR`` of that bank when the word is next read, and ``DED`` must not
       move. A flip while no write-back is pending changes nothing.
     - ``top.upset_writeback``
   * - maint
     - The next stage decodes the codeword again, so no read answer and no
       stored weight may differ and ``DED`` must not move. ``CORR`` may count
       the flip as a corrected word, at most once per flip.
     - ``top.upset_maint``
   * - hold, response
     - The register behind the slave does not change, so the next read must
       return the model's value. The specification does not name these
       registers, and we hold a response that waits in them to the rule for
       control state, so it must arrive unchanged. The run fails on every
       changed response.
     - ``top.upset_hold``

``top.upset_stream`` flips the three classes in turn, about one flip every
22 crossings, and runs half of the flips in encoder mode, where the array port
data words reach a frame. The frame of the crossing in flight is excused as in
``top.upset_datapath``. The counters of the flipped lane are read after each
link flip, and those of every lane at the start and at the end, where each
must equal its start value plus the CRC errors that the flips into it counted.
``make test`` runs 30 flips and ``make test-full`` runs 600
(``top.upset_stream_full``), because 10 flips per class reach only a few of
the 40 link and 40 port targets. Port data flips seldom change a frame,
because a flipped weight bit only matters in the one cycle in which the word
meets a nonzero operand, and a change in its low bits is often lost in the
requantization shift.

``top.upset_writeback`` flips a bit of a mapped word of the active bank, polls
the write-back codeword of that slice at every falling edge, and flips one of
its bits in the cycle after it loads, before the word is written back. After
all rounds and a further 70 crossings (every mapped word is read at least once
in 64 crossings) ``CORR`` must equal two per round that landed and one per
round that did not, and ``DED`` must be unchanged. The same number of flips
then goes into idle codewords, after which the counters must not have moved,
and the active bank is read back against the model.

``top.upset_maint`` posts a shadow-bank read or read-modify-write with random
strobes, flips a maintenance codeword bit one to eight cycles later, and
checks each answer against the model. After 200 crossings, enough for a full
scrub pass of both banks, ``DED`` must be unchanged and ``CORR`` may have
risen by at most the number of flips. Both banks are then read back.

``top.upset_hold`` takes every target of the response class, four rounds for an
untriplicated register and one for a register copy. A round on an untriplicated
register first flips it while no access is outstanding and reads the register
behind it. Then the testbench holds BREADY and RREADY low and posts three
accesses of the target's direction: a weight-bank access first, because the
weight store is the slowest child, and two accesses to the target's own
register (SCRATCH for the decoder, SCRUB or a bank word for the weight store).
The responses therefore wait in the slave and in the decoder. The flip lands at
the first falling edge at which the target has loaded, which for a slave's hold
register is the edge at which its pending flag is set and for any other target
the first change of its value. A target that has not loaded after 80 cycles is
flipped anyway while the three responses are still waiting, and an
untriplicated register that never loads in its four rounds fails the run. READY
is then released, every response is compared with the model, and the register
is read back.

Every assertion is off for the two edges after a flip in these runs. The port,
write-back, maintenance and hold registers have hold or stability assertions
that report the flip itself. Turning off only the flipped instance would be
better, but Verilator 5.052 applies ``$assertoff`` to the whole model. Link
word flips are the exception and run with all assertions on. Note that
Verilator takes the assertion samples at the start of a time step, before it
evaluates the logic behind a flop written through VPI, so a flip placed in the
last step before the clock edge is sampled as the old ``d`` while the register
loads the flipped value, and ``a_write`` fires. The testbench therefore places
a link flip one 0.05 ns step ahead of the edge, and ``top.upset_link_stage``
replays such a flip (a word-valid flip at lane 5's CRC word, seed 3).

Directed cases
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - What is flipped
   * - ``top.upset_probe``
     - One copy of registers in the global, timing, weight store, bypass and
       formatter units, four times each. The copies must agree two cycles
       later, and only the own unit's upset counter may move, by one.
   * - ``top.upset_merge``
     - A copy of a maintenance-pipeline register, one to eight cycles after
       each of 300 shadow-bank writes with random strobes, then both banks
       are read back against the model
   * - ``top.upset_bank_tag``
     - Every bit of every copy of the array port's read, result and written
       tags, the swap registers and the sequencer's issue tag, under traffic
       and across a swap
   * - ``top.upset_reset_sync``
     - Each stage of each reset synchronizer, four times, under traffic, then
       both banks read back
   * - ``top.upset_word_gate``
     - 400 flips of one latch of a weight word's clock gate, half of them
       during a shadow-bank load, then both banks read back

Idle units and the scrubber
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit whose clock enable is off, or whose mode is not selected, still has to
repair and count an upset in its configuration. Once the clock is gated at
the root of each unit, with further gates for register files, weight banks
and the array tree, a vote that only runs on a clock edge could leave a
flipped copy in place until the unit wakes up. Meanwhile a second upset in
another copy of the same bit would win the vote. These runs check the cases
where that could happen. The model is not told about flips. Each run
therefore reads the counters without comparing them with the model and
checks them against its count of flips.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - ``top.upset_idle_config``
     - One bit of ``ZS_THR`` in encoder mode with the bypass clock off, the
       trigger thresholds and prescaler in top-12 mode with the encoder and
       trigger clocks off, and the pedestal and gain of two channels,
       ``QOFFSET``, the lock thresholds and ``SCRATCH`` after 20 empty
       crossings. Each register gets two flips of the same bit in two
       different copies, 8 or 12 idle crossings apart. The copies must agree
       two cycles after each flip and again at the end of the idle stretch,
       with no slow-control access in between, and only the unit's own upset
       counter may move, by exactly one per flip. The unit is then woken
       (clock enable set, mode selected, data on the lanes) and every frame
       and every read-back of the flipped registers must match the model.
   * - ``top.upset_idle_units``
     - Every configuration register of the target list (two calibration
       channels of the 64 or 32) and two control registers of every unit,
       drawn from the list, each in a setting where its unit is idle. The
       global, timing, link, decoder, bypass and formatter registers are
       flipped in encoder mode with the bypass clock off, the trigger,
       encoder, requantization and weight store registers in top-12 with the
       encoder and trigger clocks off and ``SCRUB`` at 0x4000 or more, and
       the calibration, deskew and quantizer registers in top-12 with
       ``LANE_EN`` at 0 and ``CLK_EN`` at 0x10. Each configuration register
       is first written with a random value and then gets two flips of one
       bit in two different copies. After each flip the copies must agree
       two cycles later and again one crossing later, with no access to the
       unit in between, and then the unit's own upset counter must have risen
       by exactly one. All 13 counters are compared with the flips after each
       setting, so no other unit may count. Every register of the map that a
       flipped register holds, counters included, is read back against the
       model at once and again after 10 encoder crossings. A run in which
       the global, timing, link, calibration, trigger, bypass, formatter or
       weight store unit gets no flip fails. ``top.upset_idle_units_long``
       in ``make test-full`` takes every control register and three idle
       crossings per flip.
   * - ``top.upset_scrub_bypass``
     - 32 flips into distinct mapped words, alternately of bank 0 and bank 1,
       one every 8 crossings, in zero-suppression and top-12 mode in turns of
       eight flips, with no encoder crossing. Only the scrubber reads the
       words. After each flip ``CORR`` of a bank may not exceed its flips and
       must include every flip older than 250 crossings (one scrub pass of
       both banks). After the last flip and 250 more crossings each ``CORR``
       must have risen by exactly its bank's flips and ``DED`` not at all.
       After 70 encoder crossings the counters must not have moved again, and
       every flipped word is read back against the model.
   * - ``top.upset_mode_return``
     - Four rounds with ``SCRUB`` at 1 and pile-up data on every channel. In
       a bypass mode every mapped word of the active bank gets one flipped bit
       in the same cycle, and MODE returns to the encoder as soon as the
       maintenance pipeline's raw codeword holds one of the flipped words, so
       that the first encoder crossing reads words that the scrubber is
       reading at the same time. ``CORR`` of the active bank must rise by
       exactly the number of flipped words after 70 crossings, ``DED`` must
       not move, and the frames must match the model throughout. The poller
       records which flipped words appeared in the raw codeword of the
       maintenance pipeline and which in a write-back codeword of the array
       port, and a run in which no word appeared in both fails, because it
       never reached the case. The words seen by both, and about one in 24 of
       the others, are read back against the model.

Run lengths
~~~~~~~~~~~

To keep CI within its time, ``make test`` runs shorter variants of four upset
runs: ``top.upset_datapath`` with 70 flips (10 per unit),
``top.upset_writeback`` with 12 rounds, ``top.upset_maint`` with 100 rounds and
``top.upset_bypass_tree`` with 20 flips. Every flop class of each run still
gets flips, and every check is the same. The longer lengths run in
``make test-full`` as ``top.upset_datapath_long``,
``top.upset_writeback_long``, ``top.upset_maint_long`` and
``top.upset_bypass_tree_long``.

``top.upset`` keeps its 4,000 crossings. The bank swap that the campaign arms
takes effect only at the next orbit wrap (an orbit is 3,564 crossings), so a
shorter campaign ends before its swap and fails its check that a swap
happened under traffic.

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
separate step. Sets 0 and 8 draw their bias words over the whole field
ranges, so the biases cover the full 24-bit range and the multipliers the full
16-bit range. The other sets draw words that scale typical sums into the 8-bit
range.

A set whose latent values are all zero or saturated would check the network
only at its limits. The script therefore counts the latent values of each set
that are neither zero nor saturated, and a set with fewer than 5% of them
fails the run with a message that names it. In a set of 1,000 inputs at
latent 8 that is 400 values.

``make onnx`` installs the packages and runs the check.

Coverage
--------

``make test`` builds every testbench with Verilator line and user coverage
(``--coverage-line --coverage-user``), and each run writes a coverage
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
matches its line fails the check, which keeps the list in step with the RTL.
No unit is excluded as a whole.

The cover points are SVA cover properties in
``dv/coverage/sae_cov_points.sv``. They are bound into the design, and the
RTL carries none of them. All builds compile them. A point bound into a unit
also counts when that unit's testbench hits it. Every point must be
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
write, need an upset in a stored word, which the ports cannot make. The
weight store testbench forces flipped codewords into the bank registers, and
the top-level runs that flip stored bits by hierarchical reference are listed
under `Known limits`_.

Mutants
-------

A mutant is a one-line fault in a copy of the RTL, and
``dv/mutants/mutants.tsv`` lists each one with its old and new text and the
test that must catch it. The first draw took 30 rows across the units, half
of them in control logic, and two later draws added two rows each in place of
rows whose lines had gone. A fourth draw took one row in each new or changed
module of the deskew buffer and the weight store (M38 to M45, in
``sae_deskew_lane``, ``sae_deskew_control``, ``sae_deskew``,
``sae_weight_maint_pick``, ``sae_weight_maintenance``, ``sae_weight_bank``,
``sae_weight_store`` and ``sae_weight_csr``), seven of them in control logic.
These rows were drawn with the unit testbench as their test. M39 (the
empty beat of a schedule move) and M40 (the deskew unit gate) survived it,
because the unit testbench moves no schedule and never clears ``clk_en``
with crossings in flight, so they name the top-level runs that catch them
(``top.moves_9`` and ``top.lane_slots``).
When the weight CSR's queue entries took their clock-gate enables from
registered state, the line of M26 went, and one row drawn from
``sae_weight_csr_queue`` took its place (M46).
``scripts/mutants.py draw`` picks the lines of one unit with ``shuf`` from a
fixed seed, taking as many control lines as the command asks for, and takes
each fault from a fixed list of operators. The operators are tried in order
and the first match on the line is changed, for example ``==`` to ``!=`` or
the first ``||`` to ``&&``. The table is committed before its rows run, and a
later draw only adds rows.

``make mutants`` applies each row to a separate copy under ``build/mutants``
and runs the row's test in the quick build. A row counts as caught only when
its own test fails. A survivor that is equivalent to the design is listed in
``dv/mutants/waivers.txt`` with the reason, at most two in all, and any other
survivor fails ``make mutants``. Listing a survivor in
``dv/known_issues.txt`` does not change that, because the mutant script does
not read that file.

The kind column says how a row came in. The draw sets ``control`` or
``data`` from the names on the line (a state, valid, enable, pointer or
similar name makes it control). Rows of kind ``hand`` were written by hand to
cover one change, and we keep them as a record but do not count them among
the drawn mutants:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Why it is not drawn
   * - M33
     - ``swap_pending`` in ``sae_timing``
     - The fault puts back the old STATUS rule, and no operator applies to the
       line
   * - M34
     - ``status_bank`` in ``sae_weight_swap``
     - The fault puts back the old STATUS rule, and no operator applies to the
       line
   * - M35
     - Flag register enable in ``sae_encoder_seq``
     - The line was picked by hand when the shared zero-flag register was
       added, and only its fault comes from the operator list

When the RTL moves a drawn line, its row follows to the new line number, and
to the new file when the line moves into another module, as M13 and M31 did
into the lane and control parts of the deskew buffer. When
the line is rewritten, the row takes the fault that the operator list gives
on the new text, so M27, drawn on ``counter_upset || csr_upset``, now changes
the first ``||`` of ``pacing_upset || counter_upset || csr_upset``. A row
leaves the table only when it does not build or its line is gone, which means
deleted or rewritten so that no operator applies. M25 left this way, because
its mode check was taken out of the formatter line, and so did M21 and M29,
because the bias read moved from requantization to the encoder and the array
port's repeat-read loop went with its second tag compare.

Known limits
------------

The model follows the most natural reading where the specification leaves
a case open. These choices are the ones most likely to differ from the
design:

* The swap cutoff needs a full period reached by counting. We take every
  applied request that counts in ``ALIGNS``, and an orbit-zero that starts a
  period, as breaking the count. A resync or link-reset in the cutoff's
  period, or a request that is due at its end, also blocks the cutoff.
* A resync or link-reset drops a request that has not been applied yet.
* Earlier moves are run end to end only at 1, 9, 10, 25, 39 and 49 cycles.
* The specification leaves the payload of a crossing undefined when the
  encoder clock started or stopped while it was held. ``swap_window_clock``
  compares the crossings read out while ``CLK_EN`` bit 2 was clear in their
  header and CRC only and every later crossing in full, which is a narrow
  reading of the rule for the first crossings after the clock returns.
  ``swap_window_mode`` and ``swap_window_clock`` start and stop the encoder
  clock in every cycle from C+1 to C+16, and the release stays at D as the
  specification gives it, whatever the clock does.
* The specification does not say in which cycle a lane event shows in its
  counter relative to the AR handshake of a read. The model is asked at the
  first RVALID cycle, so a counter read while errored frames keep arriving
  could differ by one.

``make test`` runs seed 1 only. ``make test-full`` adds seeds 2 to 12 of
``top.bitexact``, seeds 2 to 4 of ``top.first_cycle`` and ``top.reset_mid``,
and seeds 2 and 3 of ``top.upset``. The upset runs use a separate build and run
only in the 64/16 build. After a reset-synchronizer flip the upset counters are
re-read as a new baseline instead of being checked for an exact count.

The unit testbenches take types, internal port widths and the configuration
struct from ``sae_pkg``, and every expected address, reset value, count,
field width and latency from their own tables. The decoder's bound checker
takes the child of an address from ``csr_decode`` and its queue depth from the
configuration struct, so it would share an error in them, and ``unit.axil``
checks both against its own table. The top-level lane model computes its CRC
itself and checks it against the C model's.

Layer two of the crossing before a schedule move has little slack. Nine added
cycles delay it by nine cycles, and its frame is kept because the formatter
takes an encoder result up to one cycle late at the frame read. After a move
to an earlier schedule that leaves no full period on the ten-cycle grid, one
empty deskew beat runs the pending layer two on time.

SECDED corrections, uncorrectable words, the staging register and the
scrubber cannot be reached through the ports without an upset. Apart from the
upset runs, two top-level runs change stored bits by hierarchical reference
and flip the same bits in the model:

* ``weights_scrub_write`` flips one bit of a stored shadow-bank word with
  ``force`` and ``release`` on its flop, then times a write to that word
  around the scrubber's visit.
* ``sc_uncorrectable`` (64/16 and 32/8) flips one bit, and later two distinct
  bits, of two stored shadow-bank words. It checks corrected reads and a
  partial write over a single-bit error, SLVERR with the raw halves on reads
  of an uncorrectable word, SLVERR on partial writes to it, the rebuild from
  two staged full halves, and the loss of a staged half when a half of the
  other uncorrectable word is staged.

The model has no scrubber. It corrects and counts a word at its next access,
and its word and correction counter agree with the design once the test's
write has completed, whichever of the scrubber and the write came first.
``weights_scrub_write`` therefore reads the counters only after the write,
and it reads which came first from the design's maintenance grants, for
coverage only. ``sc_uncorrectable`` sets ``SCRUB`` to 0xFFFF, so that at most
one scrub read meets a flipped word. It checks ``CORR1`` and ``DED1`` against
its own count of flips and reads instead of the model, and two reads of an
uncorrectable word must raise ``DED1`` by two or three.

Gate-level simulation and power
-------------------------------

The synthesized netlist of the default build (64 channels, latent 16) is
simulated in Icarus Verilog with the ASAP7 RVT cell models. Icarus has no DPI,
so the model cannot run next to the netlist. Instead ``tb_top`` records a run
with ``+vectors=FILE``: one line per cycle with the input port values it
drives and the output values that the model expects, together with the care
masks the scoreboard uses. ``dv/gate/tb_gate.sv`` then drives the netlist with
those inputs and compares the outputs 1 ns after the falling edge, as
``tb_top`` does.

A replay starts either from X or from seeded random flop values. From X it
shows whether the reset brings every output to a known value. The compared
runs start every flop from 0 or 1 instead (``+random_init``), because silicon
powers up with definite values, and the RTL runs start from random values for
the same reason. From X, the cell models keep an X in registers that are
never loaded, and in encoder mode such an X reaches the outputs (see
`Netlist from X`_). The values come from Icarus's
``$urandom`` with its fixed default seed, and all replays of one compiled
netlist start from the same state. The clock-gate latches are transparent
while the clock is low at time zero, so they take their value from the
seeded flops. The compare itself stays strict, and any X or difference fails.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Compared in the replay
   * - Reset (``rst_n`` low or the internal reset not yet released)
     - READY/VALID, ``out_valid``, ``out_sof``, ``out_eof`` and ``trig_valid``
       are 0
   * - Every cycle after the internal reset releases
     - Every bit of every output port is 0 or 1, and an X or Z fails with the
       name of the port. Frame and trigger ports equal the model under the
       scoreboard's care masks. BRESP, RRESP and RDATA equal the model at each
       response handshake. AWREADY, WREADY, ARREADY, BVALID and RVALID equal
       the RTL run.

The model is not cycle-accurate on the AXI handshakes, so the replay holds
the netlist to the handshake cycles of the RTL run it was recorded from. This
is an equivalence check against the RTL on those five ports only. It is
needed because the replayed inputs are fixed and cannot follow a netlist that
answers in another cycle. An X on a compared bit counts as a mismatch.

Cell models
~~~~~~~~~~~

``dv/gate/sim_cells.py`` writes the cell library for Icarus from the
platform's ``verilog/stdcell`` files (``*RVT*.v`` and ``empty.v``). These
files define the same UDPs several times, which we keep once, and we drop the
timing checks. Flop outputs get a 10 ps clock-to-Q delay. Without it, a flop
behind a ``sae_clock_gate`` AND gate sees its clock edge a few delta cycles
after the ungated flops have already changed, and can sample the new values.
Combinational cells stay zero-delay, so the activity has no glitches.

Two changes make the replay faster:

* The plain and asynchronous set/reset flops are ``always`` blocks with the
  same function (``--fast-flops``), because their UDPs are evaluated on
  every clock and data edge. They start at X like the UDPs, and set
  dominates reset on ``DFFASRHQNx1`` as in the UDP table. They differ from
  the UDPs only while a clock, set or reset pin is X. On a clock edge from 0
  to X, for example behind a clock gate with an unknown enable, they load D,
  where the UDP gives X unless D equals Q. Latches, the clock-gate cells and
  scan flops keep the platform models.
* Every combinational cell built from more than one gate is rewritten
  (``--table-cells``). The platform models build an AOI221, for example,
  from ten gate primitives and nine named internal nets, which Icarus
  evaluates and stores one by one. Where the cell name gives the function
  (AO, OA, AOI and OAI groups, NAND, NOR, XOR, XNOR, MAJ), the cell becomes
  one continuous assignment such as ``~((A1 & A2) | (B1 & B2) | C)``. The
  few others (full and half adder, A2O1A1I and the like) become a UDP whose
  table is the cell's gate model evaluated on 0, 1 and X. The generator
  then simulates each rewritten cell against its platform model on all
  0/1/X/Z input vectors. A formula that differs falls back to its table, and
  a table that differs stops the build, so the replay computes the same
  values, X included.

``GATE_STOCK_CELLS=1`` selects the unmodified platform models for both
targets.

Runs
~~~~

``make gate`` records ``top.bitexact`` with 100 crossings of mixed traffic
(``GATE_CROSSINGS`` sets the count) and replays it twice on the netlist, at
the same time when ``GATE_PARALLEL`` allows, then once on the RTL from X as
``make gate-rtl`` does (see `Netlist from X`_). The netlist replay from X
stops after 1,000 cycles (``GATE_X_CYCLES``), well after the internal reset
releases. The other two run to the end. All three must pass.

``make power`` runs the power scenario of ``tb_top`` (``+test=power``) three
times with the same seed and replays the runs from the seeded start. Each run
brings the block up and then holds one mode and one input pattern for a
measured window of 200 crossings (``POWER_WINDOW``). The bring-up writes a
random configuration with the lanes idle, starts the lanes at BX 3386, loads
the weights into bank 1 over AXI while the lanes align, and arms the bank swap,
which takes effect at the orbit wrap shortly after the load. The mode is then
written, and the window starts 15 crossings later, after the drain time of the
other mode's clock enable (102 cycles, L + 40).

.. list-table::
   :header-rows: 1

   * - Window
     - Mode
     - Pattern
   * - ``encoder_full``
     - Encoder
     - Exact, 100% occupancy
   * - ``encoder_5pct``
     - Encoder
     - Exact, 5% occupancy
   * - ``threshold_full``
     - Zero suppression
     - Exact, 100% occupancy

The windows are set by channel occupancy, which the interface specification
defines under Calibration and quantization as the fraction of channels whose
activation is nonzero after the shared exponent. The exact pattern
(``+pattern=exact``) builds every crossing of the window before the senders
reach it. It picks the hit channels at random and gives each of them a
calibrated energy from L to 2L, with L drawn per crossing between 512 and
6,000. A hit then holds more than half the mean energy of the hits, which the
shared exponent cannot round to zero at any QOFFSET. Its raw value is the
pedestal plus the energy divided by the gain, rounded up. Every other channel
gets a raw value at or below its pedestal and calibrates to zero. The number
of hits is spread evenly over the crossings (at 5%, three hits in four
crossings and four in the fifth, 3.2 on average), so any 200 crossings in a
row hold exactly 5% or 100%. Every hit is also above the zero-suppression
threshold, which the random configuration keeps at 400 or less, so the
zero-suppression window has all 64 channels hit.

We count the occupancy in the testbench, not in the design. After the bring-up
``tb_top`` reads the pedestals, gains and QOFFSET from the model, and for every
crossing that the senders start during the window it calibrates and quantizes
the 64 energies itself and counts the nonzero activations. A crossing of the
exact pattern with a count other than the one it was built with fails the run.
The run prints the mean
(``occupancy: 200 crossings, 3.200 of 64 channels nonzero``), and
``make power`` fails when an exact window is more than 0.5 points away from its
occupancy.

``make power`` also records the mixed pattern (``+pattern=mixed``, the
shower, noise and pile-up mix of ``sae_pattern``) at 100% and 5% in the RTL
(``mixed_full``, ``mixed_5pct``) and reports its occupancy, but it does not
replay it on the netlist. Next to a shower most of the small energies
quantize to zero, so that pattern feeds the array far fewer nonzero
activations than its percentage says and is not used for the ratios.

The three recordings are identical up to the mode write and the pattern change,
and we replay that part once. ``scripts/gate.sh`` finds the first line where
the vector files differ and checks that no window starts before it. At that
cycle ``tb_gate`` calls ``$sae_fork`` (``dv/gate/sae_gate_fork.c``), which
forks the simulator into one process per window, and each process reopens its
vector file at the same position. The operating system copies the simulator
state, and each branch continues from the state the netlist had reached.
``GATE_PARALLEL`` (default 2, at most 3) branches simulate at once, and the
others wait. Each branch writes a separate log. A replay stops after 200 failed
checks (``GATE_MAX_FAILURES``), because a netlist that has gone wrong seldom
recovers.

Each branch dumps its window alone into a named pipe that ``gzip -1``
compresses, and OpenSTA reads the compressed file with ``read_vcd``. No plain
VCD is written to disk. ``report_power`` runs at the typical corner (ASAP7 RVT
TT Liberty files, 0.7 V, 25 °C) with a 2.5 ns clock. OpenSTA measures only the
windows whose replay matched the model. It starts on a window as soon as that
branch has ended and fewer than ``GATE_PARALLEL`` replays and OpenSTA runs are
going on, so the two shorter windows are measured while the full-occupancy
branch still runs.

Power breakdown
~~~~~~~~~~~~~~~

After the total, ``dv/gate/power.tcl`` takes the power of every leaf cell
from OpenSTA (``sta::instance_power``) and sums it by hierarchy row and cell
type. A row is a unit (an instance directly below ``sae_top``) or an instance
one level further down that synthesis kept as a module. The other cells of a
unit, including every submodule that synthesis flattened into it, form the
unit's row of other cells, and the cells of ``sae_top`` itself form one more
row. Each row is split three ways:

.. list-table::
   :header-rows: 1

   * - Column
     - Contains
   * - Clock pins
     - The internal power that every flop and latch draws at its clock pin,
       and the internal and switching power of every cell that drives a
       clock. Today these are the AND gates of the ``sae_clock_gate``
       instances, and the same rule takes in ICG cells and clock buffers. The
       switching of a gated clock net is the switching power of its AND.
   * - Other switching
     - All other internal and switching power, including the data pins and
       outputs of flops and latches and the voter of each clock gate
   * - Leakage
     - Leakage of every cell

A cell drives a clock when OpenSTA finds the clock at its output (pin
property ``clocks``), the same rule that puts a cell into the Clock group of
``report_power``. The clock-pin power of a flop or latch is measured rather
than estimated. ``power.tcl`` removes the clock, sets the activity of every
register clock pin (``is_register_clock``) to zero, and asks for the power of
each flop and latch again. The drop in its internal power is its clock-pin
power. The clock has to go first, because otherwise OpenSTA keeps the clock's
own activity on the pins that the clock port drives directly. The script
prints the power of the clock-driving cells before and after the removal.
These cells have an input on the clock port, so the two figures must agree to
0.5%, which shows that the port's pins now take their activity from the VCD.
In a netlist where every clock-driving cell has a register clock pin itself
(ICG cells only), the flops and latches are compared instead, which costs one
more power update.
The clock-pin column is also split over flops, latches and
clock-driving cells for the whole design.

The netlist has no clock tree before placement, and the clock is ideal. Clock
buffers and the clock wiring are not counted, and neither is the switching of
the clock port's net, which has no driving cell. They add a term at the clock
root that does not follow occupancy, and the ratios will rise after clock-tree
synthesis.

``scripts/power_report.py`` reads the three reports and the five occupancy
lines. It prints the totals and occupancies, the two ratios against their
targets, and the breakdown per unit and kept second-level instance for every
window, and it writes the same breakdown as reStructuredText tables to
``build/power/breakdown.rst``. It fails when a window was not measured, a
report section or occupancy line is missing, a line cannot be parsed, a cell
type is not in the Liberty files, the rows add up to more than 0.1% away from
the total, less than half of the pins were annotated from the VCD, an exact
window misses its occupancy, or a ratio misses its target.

Icarus compiles with a copy of its configuration that leaves out the
``nodangle`` step, because that step merges the clock events of the flop
``always`` blocks pairwise and does not finish on this netlist. Neither
target runs in ``make ci``.

Work and activity
~~~~~~~~~~~~~~~~~

Power is only worth measuring on a netlist when the RTL shows that the
units follow their work. ``make activity`` therefore runs the three windows of
``make power`` on the RTL in Verilator (``scripts/activity.py``, one 64/16
build with assertions on, about five minutes). Bound counters in
``dv/activity/`` read the ports between units and the read enables for the
work counts, count the cycles in which every ``sae_clock_gate`` instance
passes an edge, and Verilator's toggle coverage, switched on for flops only,
counts the flop bit toggles of every instance. The run fails when a counter
is missing, a line cannot be parsed or the window is not exactly one.

At 5% occupancy layer one has far less work than at full occupancy. Layer
two takes the hidden values, which the biases keep as dense as at full
occupancy, and the bias words and requantization beats do not fall at all.
These parts do not follow the work at 5%:

* Every nonzero layer-one row feeds all 32 columns, so the tree gate and the
  accumulators open whenever any row of a cycle is nonzero, although a pair
  sum opens only for its own two rows.
* The sequencer and array tags load in every issue cycle, and all eight
  layer-one beats are issued even when their operands are all zero.
* Layer two, the hidden buffer, the output registers and requantization work
  per crossing. The biases keep the hidden values dense, so their work is
  the same in both windows.
* The 48 bias words are read in every crossing, and the scrubber reads a
  shadow-bank word every second cycle at the reset value of ``SCRUB``, which
  keeps the weight store root and the maintenance stages open.

Netlist from X
~~~~~~~~~~~~~~

Started from X, the netlist gives X frames in encoder mode, while the RTL does
not depend on power-up state. ``make gate-rtl`` elaborates the RTL with Yosys,
starts every register without reset at X and replays the same
``top.bitexact`` vectors, and all cycles match the model. The nonzero flags of
the encoder array are reset and load on the same edge as their operands, so a
set flag always belongs to a loaded operand.

In the netlist, synthesis folds the clear of the first layer-one operation
into the accumulator adder. In the netlist of 632dbf9, bit 19 of column 1's
sum comes out as ``acc_q[19] | ~acc_q[19]`` (cells ``_161314_``, ``_161313_``
and ``_161268_``), which is always 1 in silicon but X in simulation while
``acc_q`` has never been loaded, and columns 0 and 7 behave the same way. The
X then reaches the requantized activations, their nonzero flags, the read tag
of the weight store's array port, and through the write-back the stored
words and the correction counters. The write-back only returns the corrected
copy of the word just read, so in silicon it cannot change a stored word. The
unmodified platform models (``GATE_STOCK_CELLS=1``) show the same X on the
same ports from the same cycles. This is why the compared replays start from
seeded values.
