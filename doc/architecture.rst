Sigtuna-AE architecture
=======================

Sigtuna-AE is a statically scheduled pipeline on one 400 MHz clock. A bunch
crossing lasts ten cycles, and the timing unit cuts time into periods of ten
cycles, one per crossing. Nothing in the datapath waits for anything. Each
unit handles a crossing in a fixed number of cycles, and the latency is a
property of the schedule, not of the data. Only slow control uses
handshakes.

We triplicate control state and configuration and protect weights with SECDED.
The datapath is a single copy, and nothing in it lives longer than the crossing
it belongs to. An upset there can spoil that crossing but not the next.

Block diagram
-------------

::

   lanes -> link_rx -> calib -> deskew -> quant -> encoder <-> weight_store
                                   |          |        |            ^
                                   |          |     requant --------+
                                   |          |        |
                                   |          +-> bypass   trigger
                                   |                |        |
   timing ---- sched ------------->+----------> formatter <--+--> out lanes, trigger port
     ^                                              ^
   fast commands                        AXI4-Lite -> axil_decoder -> register files

The schedule
------------

The timing unit counts the phase (0 to 9), the BX and the orbit. Phase 9 of a
period is the cycle in which the latest input lane delivers the CRC word of
that period's crossing. We get there by alignment: after a link-reset, and at
each resync, the link receiver times every lane's frame of one chosen crossing
and tells the timing unit which cycle the latest one arrived in. The timing unit
then lets the current period finish and moves to the requested schedule.

A move to a later schedule stretches the gap before the next period by up to
nine cycles. A move to an earlier schedule cannot do that without losing a
crossing, and the datapath cannot take a crossing in less than ten cycles
either. So the crossings that no longer fit get short periods of two cycles,
one after the other, until the requested schedule catches up, and the first
full period after them is on the requested schedule. A short crossing is not
read out of the deskew buffer. The formatter sends a two-cycle short
frame for it right after the frame before, so every crossing still gets one
frame in order, and every full crossing keeps the latency. Only a real change
of the BX sequence (an orbit-zero miss, a jump of the lanes' numbering, or a
move of more than 49 cycles earlier or ten or more cycles later) skips
crossings, and it sets the realign flag.

Two counters follow the periods. The sequence number ``seq`` advances with
every full period and tags a crossing through the datapath and the formatter's
buffers, and it only has to cover the eight full crossings in flight.
The slot number advances with every period, short ones included, so it moves in
step with the BX. The link picks a lane frame's deskew slot from it, and the
deskew read of a full period finds its frames in that slot even when short
periods lie between the header and the read.

Everything after the deskew buffer runs off the stream of beats that the deskew
read produces. The deskew unit reads a crossing a few cycles after phase 9 and
sends its lanes one per cycle, the quantizer turns them into eight activations
per cycle, and each later unit starts on the first beat it sees. The formatter
is the one place where the schedule comes back in: it sends each frame a fixed
62 cycles after phase 9, taking the crossing's records from small buffers
indexed by the crossing's sequence number. This latency L is one design
constant, and the requirements allow at most 80 cycles.

Short frames have no records. The timing unit marks each short period, the
formatter counts them against the booking of the full period before them, and
after that frame it sends one short frame per count, two cycles each.

Input link and deskew
---------------------

Each lane unit hunts for the header position one candidate at a time, with a
running CRC, and locks after a few good frames in a row. Once locked, a lane
decides at the header whether the frame is within four crossings of its read
and which deskew slot it belongs to: the slot is the current period's slot
number plus the distance in crossings. Energies are calibrated on arrival, one
channel per lane per cycle, and written into the slot as they come. The CRC
word decides whether the slot is committed. A bad frame simply never commits,
and the read finds the slot without the expected BX and flags the lane.

A lane gives a crossing at most one frame. Once a slot holds a committed frame
of BX b, the words and the commit of any later frame of b for that slot are
dropped, whether that frame is a repeat or a mislabelled neighbour. A commit
reaches the slot registers at the next edge, two cycles before the first word
of the lane's next frame, so the guard needs no delay. A frame that loses a
word to the guard never commits, and a slot therefore never mixes two frames.
A frame that does not commit takes nothing, so a later good frame of its
crossing is still used. For example, a frame whose corrupted header names the
next crossing fails its CRC, and the true frame of that crossing right behind
it fills the slot.

A slot also closes at the check of its crossing, or at the drop of a short
period, and takes no frame at all while it is closed. The read clears the
slot's valid bit at its check, before the lane's turn in the stream, and a
frame whose CRC word comes after phase 9 finds the slot closed. The frames of
a crossing have their headers in its own period or in the four before it, so
the control part opens slot s+5 again at the end of the period with slot s.
By then every frame of the old crossing has met the closed slot and stays cut
up to its commit. Closing and opening by slot rather than by BX matters after
short periods. For example, after a move 49 cycles earlier, the late frames of
the short period of BX 7 arrive after its drop, and when an orbit-zero follows,
the full period of BX 7 eight periods later uses the same slot. These late
frames must not be read for it.

A resync or link-reset clears the buffer at the start of a full period, but the
lanes' commits reach the buffer five cycles after their CRC word. We therefore
apply the clear four cycles late, in the cycle in which the read of the period
just before it takes its last commit. Frames whose CRC word came before the
period start are then gone, and frames from the period start on are kept. The
lane applies a link-reset after the verdict of the frame whose CRC word came
just before the period start, for the same reason. From the resync pulse to
the clear, every committed slot except the one of the crossing still to be
read is about to go, so only that slot closes its BX to later frames.

The guard cannot see a resync before its pulse, though. A frame whose CRC word
comes at the period start or in the two cycles after it has already sent up to
three words into the buffer by then, and these words may meet a committed frame of the same
BX that the clear is going to drop. The lane therefore keeps such words aside
in a small holding register instead of dropping them, and marks the cut as
mendable. When the clear comes before the frame's commit, the cut is lifted and
the held words are written into the slot along with the commit. Without a
clear the frame stays cut, as any repeat does. Unlike the slot storage, the
holding register is reset, because it feeds the write data of the register
files in every commit, whether or not a word was held.

Each lane also sums its eight calibrated energies while writing, and the sum is
kept beside the slot. The read therefore needs only the partial sums to form
the module sum and the exponent, and reads each energy register file once, as
the stream into the quantizer.

The buffer is built from one part per lane and one control part. A lane part
(``sae_deskew_lane``) holds a register file for each of its eight word
positions, with one 16-bit word per slot, and keeps the BX, partial sum, zero
flags and valid bit of every slot beside them. The control part
(``sae_deskew_control``) runs the read schedule, the delayed clear, the
drops of short periods and the closed slots. It checks the crossing's slot in
all lanes at once, sends the crossing start with the lane errors and partial
sums, and then gives the lanes their turns to read, one lane per cycle,
selecting the read data of the lane in turn into the beat.

Encoder array
-------------

The array has eight rows and 32 columns. In layer one each input lane of eight
channels takes one cycle: row r carries channel 8k + r in cycle k to every
column, and column j accumulates output j. In layer two each row carries two
hidden values, one for columns 0 to 15 and one for columns 16 to 31, and the
two halves are added at the end. Layer two takes hidden values 0 to 15 in its
first cycle and 16 to 31 in its second. A period holds layer one of its own
crossing followed by layer two of the crossing just before it.

A zero operand gates itself: it holds its operand register, its products reach
the adder trees as zeros, and its weight words are not read. At low occupancy
the array and the weight banks therefore do very little.

Layer two
---------

Layer two of crossing N runs in cycles 8 and 9 of the next full period, the
one that carries layer one of N+1. The encoder numbers the cycles of a period
from the crossing's first act beat, which comes eleven cycles after phase 9,
and in the default build layer one fills cycles 0 to 7. The hidden values of N
must therefore be summed, requantized and read back within about one period.
The table follows crossing N through the default build (64 channels, latent
16), with T the cycle of phase 9 of N's period.

.. list-table:: Layer-two turnaround of crossing N
   :header-rows: 1

   * - Cycle
     - Period cycle
     - Step
   * - T+11 to T+18
     - 0 to 7 of N
     - act beats of N, layer one issued
   * - T+13 to T+16
     - 2 to 5 of N
     - layer-one bias words 0 to 3 of N read
   * - T+23
     - 2 of N+1
     - final layer-one sums (multiply-accumulate depth 5), acc beat of hidden
       values 0 to 15
   * - T+24
     - 3 of N+1
     - acc beat of hidden values 16 to 31
   * - T+27
     - 6 of N+1
     - hidden values 0 to 15 requantized into the hidden buffer
   * - T+28
     - 7 of N+1
     - hidden values 16 to 31 requantized into the hidden buffer
   * - T+29, T+30
     - 8 and 9 of N+1
     - layer two of N issued, layer-two bias words 4 and 5 read
   * - T+35
     - 4 of N+2
     - acc beat of the latent
   * - T+39
     - 8 of N+2
     - latent requantized and passed to the trigger unit as one beat of 16
       values
   * - T+62
     -
     - last word of N's frame (L)

Requantization has four stages and sixteen lanes, so every acc beat goes
through it as one beat. The first stage adds the bias with 24-bit saturation
and applies ReLU, the next two form the 24 x 16 rescale product, and the last
shifts with round half to even and saturates to INT8. Each lane is a module of
its own (``sae_requant_lane``), clocked by the four stage gates that
``sae_requant`` keeps for all lanes together with the beat tags and the weight
flags.

The sequencer reads each half of the hidden values from the hidden buffer one
cycle before it issues it. A single hidden buffer is enough, because a
crossing's hidden values are read back within two cycles of being written and
the next crossing's arrive ten cycles later.

The bias words must be in place when a beat enters requantization, and they
cannot be read in that cycle. Outputs l and 8+l of one beat keep their bias
words in the same bias slice, which has a single read port, and fetching them
one after the other would cost cycles that the schedule does not have. The
encoder therefore reads them ahead, one word per bias slice per cycle:
layer-one words 0 to 3 of a crossing in cycles 2 to 5 of its own period, and
layer-two words 4 and 5 in the two layer-two issue cycles. Requantization holds
each crossing's words in read-ahead registers for that crossing's beats only,
and an upset there spoils one crossing but not the next. These registers, the
delay line of the bias reads and the choice of each lane's word from them form
the module ``sae_requant_readahead``.

A move to a later schedule adds up to nine cycles before the period of N+1,
and layer two of N moves with that period. The encoder result normally
arrives a few cycles before the formatter reads the records, and the formatter
also takes a result that arrives in the read cycle or in the cycle after it,
straight from the trigger unit. This late path absorbs the nine added cycles
(``top.moves_9`` moves back by nine cycles), and L = 62 is the smallest
latency for which it does. With L = 61 in the RTL, the model and the
testbench, ``top.moves_1`` and ``top.moves_9`` in ``make test`` sent frames and
trigger bits without the encoder result of the crossing before the move.

A move to an earlier schedule can leave twenty or more cycles between full
periods, and short periods have no layer one and no layer-two slot. When the
move leaves no full period on the ten-cycle grid of the last full period, the
deskew unit sends one empty beat in mode 3 on that grid. The encoder takes it
as a period without layer one and runs the pending layer two of N at T+29 and
T+30, and the layer-two slot of the next full period stays idle. The quantizer
reports a crossing only at its last beat and the bypass unit ignores mode 3,
so the beat leaves no record. For example, after a move 49 cycles earlier the
short periods and added cycles fill T+1 to T+21, and the next full period
starts at T+22. Without the empty beat, layer two of N would run at T+50, and
its score would be ready only about when N's frame leaves.

Weight store
------------

Weights live in 40 slices per bank, each a small register file of 72-bit Hsiao
words. A weight word holds the eight weights that one operand meets in eight
adjacent columns, so each operand reads only its own words. Every read is
corrected on the way to the array, and a corrected word is written back. The
bank that each kind of read uses (layer-one weights, layer-two weights, and the
two kinds of bias reads) comes from triplicated swap state, so a swap at the
orbit wrap moves each kind over when the first crossing on the new bank
reaches it.

The crossings before a swap keep reading the old bank for a while after the
cutoff, because a crossing's layer two runs in the period after its layer one.
Each kind of read moves to the new bank at its first read of a crossing after
the cutoff, which we recognize by the 3-bit sequence number. The first reads
of a kind trail the act beats of their crossing by a fixed number of cycles.
The table counts them from the cutoff C, which is phase 9 of the last crossing
before the swap (``swap_seq - 1``).

.. list-table:: First reads of the old crossings after the cutoff
   :header-rows: 1

   * - Kind
     - First reads
     - Old crossings
   * - layer-one weights
     - ``swap_seq - 1`` at C+11
     - 1
   * - layer-one biases
     - ``swap_seq - 2`` at C+3, ``swap_seq - 1`` at C+13
     - 1
   * - layer-two weights
     - ``swap_seq - 3`` at C+9, ``swap_seq - 2`` at C+19, ``swap_seq - 1``
       at C+29
     - 2
   * - layer-two biases
     - as the layer-two weights
     - 2

Each kind takes as old the crossings whose first read comes after the first
period on the new bank has ended (C+10), which gives the counts in the last
column. A single window of two would take the layer-one reads of the first
crossing on the new bank for old ones, and they start at C+21, well before the
release.

The old bank is released by a timer of 43 cycles that counts only the cycles
of full periods. Added cycles and short periods both delay the periods that
carry the old crossings' layer two, by at most their own length, so the timer
holds in them. Without a move the last reads of the old bank, the layer-two
bias reads of the cutoff's own crossing, come at C+29 and C+30. The release
keeps the same distance from them after any move, well clear of the six-cycle
guard that the swap unit's assertions check. When a move leaves ten cycles or
more without a full period, the deskew's empty beat keeps the old crossings on
time and the timer simply waits longer than needed. The timer runs the same
way whatever the mode and the encoder clock do. A kind also moves on a first
read that comes while the encoder clock is off, because the sequencer still
issues it. A crossing that starts its reads before the clock returns therefore
stays on one bank.

Slow control and the scrubber share one in-order maintenance pipeline on the
shadow bank. The pipeline reads one word of one bank at a time. Each bank
picks that word from the read words of its 40 slices, with the triplicated
slice of the pipeline's read stage as the select, so the pipeline takes one
codeword per bank. Reads of the active bank in encoder mode borrow the
array's own corrected read of the word, forcing it if the operand would skip
it. Such a captured read takes its half word and the uncorrectable flag into
a triplicated capture register of its read-queue entry in the cycle the word
arrives, and the entry takes them from there one cycle later. The array's
read data comes late in the cycle, and in this way it reaches only flop
inputs and no clock-gate enable. For the same reason the gate of a queue
entry opens in every cycle in which the entry is valid and not yet done,
whether or not it changes, because the maintenance grant, the capture hit and
the pipeline's result all arrive late. A counter clear combines the write
valid with the decoded address in its last gate.

Slow control
------------

The AXI4-Lite target keeps one holding register for AW and one for W, and two
order queues of four. Requests go to the register files in order, and responses
come back in acceptance order, so a slow child holds up the children behind it.
All of the decoder's state is triplicated, as is every configuration register
in the register files.

Upsets
------

Every triplicated register votes its three copies every cycle and rewrites them
when they disagree, and each unit counts those cycles. Each copy has its own
reset synchronizer, so an upset in one synchronizer cannot clear all three
copies at once. Clock gates hold their enable in three latches for the same
reason: a single flipped latch would otherwise clock a weight word with another
word's data and leave a valid codeword behind. The second stage of each reset
synchronizer takes the majority of the three first stages, so the copies
always leave reset on the same edge and no voter sees a mismatch after a reset.

Power
-----

Power has to follow occupancy, so we clock a register group only in the
cycles in which it can take a new value. Every gate is one ``sae_clock_gate``:
the enable is caught in three latches while the clock is low, voted, and
ANDed with the clock. Gating works at three levels.

The gates form a tree, because a gate's own three latches and AND see every
edge of the clock that feeds it. A unit with a root gate runs everything it
holds, fine gates included, on the root's output, so a shut unit clocks nothing
at all. The clock controller keeps one clock enable for each of the
calibration, deskew, encoder, trigger and bypass units (``CLK_EN``, all set
after reset). The encoder and trigger enables also drop once encoder mode has
been left for longer than the latency plus 40 cycles, and the bypass enable
likewise after a bypass mode, so that the last crossing of the old mode can
finish.

.. list-table:: Root and second-level gates
   :header-rows: 1

   * - Unit
     - Gate
     - Open when
   * - calibration
     - root
     - its clock enable, a beat or commit in either stage, a register access,
       or the configuration gate below it
   * - calibration
     - pedestal, gain and ``q_offset`` registers, below the root
     - a register write
   * - deskew
     - root
     - its clock enable, or schedule work in flight (read point, empty period,
       capture, gap counter, clear, stream)
   * - quantizer
     - root
     - a crossing is inside the quantizer
   * - encoder
     - root
     - its clock enable, an issue, a multiply, pair or sum tag, or a result
       still being serialized
   * - encoder
     - operand registers of each of the four column groups, below the root
     - a nonzero operand of that group in the issued cycle
   * - encoder
     - operand register of the sequencer and layer-two read register of the
       hidden buffer, below the root
     - a nonzero operand in the next beat, or a read of a nonzero half-row
   * - encoder
     - array tree and accumulators, below the root
     - a nonzero operand at the multiply stage, a pair or sum activity flag in
       any column, or an accumulator clear
   * - requantization
     - root
     - its clock enable, or the pipeline gate below it
   * - requantization
     - pipeline, below the root
     - any tag, an incoming beat, or a change of the weight flags
   * - weight store
     - root
     - the encoder enable, init, a swap, array-port or maintenance work in
       flight, a due scrub, a slow-control request or a queued response
   * - weight store
     - one write gate per bank, below the root
     - init, a write-back or a maintenance write to that bank
   * - weight store
     - one read gate per bank, below the root
     - an array or maintenance read of that bank
   * - bypass
     - root
     - its clock enable, or a booked result (a flight entry, a deferred or
       registered emit)
   * - bypass
     - each sort and merge stage of the top-12 tree, below the top-12 gate
     - the stage takes a list
   * - trigger
     - root
     - its clock enable, a square, sum or result tag, or a register access
   * - trigger
     - thresholds, prescale and zero-suppression threshold, below the root
     - a register write
   * - clock controller
     - root
     - a register access, a drain counter step, a swap request, or an upset in
       any unit, which its upset counters must count
   * - timing
     - register file and the three event counters
     - a register access or a counted event

Every gate in the table except the requantization root, the encoder's
operand and read registers and the weight store's bank gates is a
``sae_unit_gate``.
It also opens on a copy mismatch of any triplicated register below it, for one
more cycle after the mismatch, and while reset is asserted. The mismatch term
keeps voter refresh and the upset counters working while a unit is idle. The
extra cycle is there because the refresh and write checks of ``sae_tmr_reg``
sample on the gated clock, and without it their next sample could fall on an
edge opened much later by another mismatch. The hold flop of a second-level
gate runs on its parent's clock, which is open whenever the hold is set. A
child's enable implies its parent's in the same cycle, and each module checks
this with an assertion on the free clock.

A gate's enable must settle before the rising edge, like the D input of a
flop, and a root enable collects terms from the whole unit. We therefore
build the weight store's root enable from flops, port valid bits and the
encoder enable only. Each child reports busy from its own in-flight flags
(tags, stage valid bits, queue occupancy), and the error counters need no
term, because their increments come from children that are busy anyway and
their clears from a slow-control write request. The exact condition, every
register write below the root, is kept as the assertion
``a_root_covers_writes``.

Only what must see every cycle stays on the free clock:

- the link receiver, which must keep lock, counters and window results of a
  disabled lane,
- the low four bits and due flag of the weight store's scrub pacing
  counter, whose request opens the store's root. The upper bits change at
  most once in 16 cycles and have a gate of their own,
- the encoder's period counter and crossing registers,
- the schedule of the timing unit (phase, BX, sequence, orbit, commands,
  pulses, swap and events), which advances in every cycle,
- the formatter. A frame leaves in every period of every mode and a booking
  waits 50 cycles, so five or six are pending at any time and a root would
  shut only in the first cycles after reset. Its record buffers are read only
  when their record is present, so the bypass read registers rest in encoder
  mode and the encoder's in the bypass modes.

The second level is storage. A word of a ``sae_regfile`` is clocked only when
it is written, and the read register of the file only when it is read
(``rd_en``). A weight word therefore sees a clock edge only at initialization,
at the write-back of a corrected word and at a slow-control write. The 40 read
gates of a weight bank hang below one read gate of the bank, so in encoder
mode the shadow bank's read gates see the clock only for scrub reads. A deskew
word is written only with a nonzero energy, and a zero energy only sets the
zero flag of its slot.

Triplicated registers of three bits or more sit behind one gate that clocks all
three copies and opens on ``we || mismatch``. A quiet register draws no clock,
and a copy that disagrees is rewritten in the next cycle as before. Registers
of one or two bits keep a load-enable mux on the free clock. A gate brings
three latches and an AND gate that are clocked in every cycle, which does not
pay for the three or six flops it would stop. Note that 29 triplicated
registers have ``we`` tied high (the link lanes' position, stage and lock
state, among others). A gate on them could never shut, so they are built
without one (``GATED = 0``). Where part of a register stays the same for a
whole frame, it is split off and written only when it changes. The slot and BX
of each calibration stage are an example: they load once per frame, while the
word index and flags load with every word.

The third level is activity in the datapath. Each pipeline group has its own
gate that opens when its stage holds a valid value, in most places only a
nonzero one, or while a pipeline behind it still holds data. The array is the
main example. A zero operand keeps its operand register, and the weight and
bias words in the weight store's array port are loaded only for the slices
that an operand asked for. Refresh reads and the capture reads of slow
control still read and correct their words, but they leave these registers
alone, so the multipliers behind a zero operand do not toggle.

The control registers of the weight store are split by how often their fields
change, because a triplicated register clocks all of its copies whenever one
field changes. A maintenance stage clears only its valid bit after an
operation. It keeps the word address in a small register and reloads the rest
of the request (operation, queue entry, half, data and strobes) only when it
differs, which it does not from one scrub to the next. In the array port the
mask of forced reads has a register of its own, because refresh and capture
reads are rare. The result and written tags load their bank and word fields
only together with an error flag, so without errors they stay still, and two
trail bits keep the port busy for the two cycles after the last read.

The array columns are gated by rows as well. In layer one every column sees
the same rows, and at low occupancy a cycle usually has one nonzero row at
most. In each column, each of the four pair sums has a gate that opens when
one of its two rows is nonzero, and the accumulator has one that opens on a
load. A cycle in which only row 5 is nonzero clocks the pair register of rows
4 and 5 in every column, and the accumulators one cycle later, while the other
three pair registers stay shut. The pair activity flags run on the tree clock.

.. list-table:: Gated groups of the default build (64 channels, latent 16)
   :header-rows: 1

   * - Unit
     - Group
     - Open when
   * - every unit
     - ``sae_tmr_reg`` of three bits or more, except the 29 that are
       written in every cycle
     - a write or a mismatch of the copies
   * - weight store
     - bank words
     - the word is written
   * - deskew
     - energy words
     - a nonzero energy is written to the word
   * - formatter
     - record buffer words
     - the word is written
   * - weight store, deskew, formatter
     - register-file read registers
     - the file is read
   * - weight store
     - bank reads
     - the bank is read
   * - weight store
     - array port weight and bias words, per slice
     - an operand asked for the slice (``read_tag.used``)
   * - weight store
     - array port write-back codeword, per slice
     - a new single-bit error is to be written back
   * - weight store
     - maintenance raw, corrected and written codewords
     - the read stage, the correction stage or the write holds an operation
   * - calibration
     - pedestal and gain stages, per lane
     - the stage takes an energy above the pedestal
   * - deskew
     - slot BX, partial sum and zero flags, per lane and slot
     - a word or a commit for that slot arrives
   * - deskew
     - held words, per lane
     - a word meets only a committed frame of its BX
   * - deskew
     - running partial sums, per lane
     - a nonzero energy, or the first or last word of a frame
   * - deskew
     - start partial sums, read keep flags
     - the read of a full period is checked, a lane is streamed out
   * - quantizer
     - half sums, module sum, exponent, shift, output, record and bypass
       stages
     - the stage takes a valid input (the shift stage only in encoder mode)
   * - encoder
     - operand registers of the sequencer and the array
     - any operand of the cycle is nonzero
   * - encoder
     - operand zero flags of the sequencer and the array
     - a flag changes
   * - encoder
     - column pair sums, per pair of rows
     - either row of the pair has a nonzero operand at the multiply stage
   * - encoder
     - column accumulators
     - the accumulator loads (a product in the pair stage, or the first
       operation of a layer)
   * - encoder
     - hidden buffer, per beat of sixteen values
     - the beat is written
   * - encoder
     - layer-one and layer-two results
     - the layer's final sums arrive
   * - requantization
     - stages (bias add, two multiply stages, output), all lanes
     - a beat with at least one used lane enters the stage
   * - requantization
     - multiplier operands, partial products and product, per lane
     - the lane's value in the stage is live
   * - trigger
     - square, sum, hold and result stages
     - the stage loads
   * - bypass
     - input stage
     - a beat is accepted or still held
   * - bypass
     - zero suppression, top-12 sort and merge tree
     - a beat of that mode arrives, or its pipeline is busy
   * - bypass
     - result register
     - a result is sent
   * - formatter
     - frame buffer, per row of four words
     - a frame is fired or a short frame is loaded, or a frame is being sent
       and the row still holds words that will be sent
   * - formatter
     - late encoder result
     - the encoder result arrives in the read cycle
   * - formatter
     - output lanes
     - a frame is being sent, or a lane is still nonzero

As an example, take a crossing in encoder mode in which every energy is at or
below its pedestal. The calibration stages and the deskew energy words draw no
clock for it, and its layer one loads no array operand and asks for no weight
word. The deskew slots still record the zero flags, the quantizer stages still
step through the crossing, and its layer two still runs on the hidden values
that the biases give.

Requantization shows why the gates follow the stages rather than the lanes.
The encoder sends three acc beats back to back in every period (two of layer
one and the latent of the crossing before), and the biases make nearly every
sum nonzero, so a gate per lane that covered the whole pipeline would be open
in most cycles. Instead each of the four stages has one gate for all lanes,
opened as a beat enters it, so each stage sees three edges per period. A value
is live when it is nonzero after ReLU and its multiplier is nonzero. Only live
values reach the multiplier operands, partial products and product, and these
registers have a second gate per lane below the stage gate. The live
flags are loaded as a beat enters a stage and are read only while the stage
holds a beat. They are not cleared and keep no gate open.

A few groups stay on the free clock. The link receiver's input registers and
running CRC take a lane word in every cycle whatever the occupancy. The
SECDED flags along the array are a handful of single flops, and the
slow-control response registers load through an enable only on an access.

The enable latches are triplicated for the same reason as the register
copies. With the triplicated registers behind gates, one flipped latch could
otherwise also hold all three copies of a register through a write.
