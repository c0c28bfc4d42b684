Sigtuna-AE interface specification
==================================

Sigtuna-AE takes the 64 channel energies of one bunch crossing on eight input
lanes, calibrates and quantizes them, runs a 64-32-16 INT8 encoder and emits
one frame per crossing on two to four output lanes at the fixed latency L. A
crossing lasts ten cycles of the single clock. Everything at the ports is
specified here, with the numbers that verification needs. The 64/16 build is
described, and the 48/12 and 32/8 builds differ only where stated.

Ports
-----

All ports are synchronous to the rising edge of ``clk``. N is the number of
input lanes (channels / 8).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``lane_data``
     - in
     - N x 16
     - One word per lane per cycle
   * - ``lane_valid``
     - in
     - N
     - Low marks the lane's word of that cycle as lost
   * - ``fc_valid``, ``fc_cmd``
     - in
     - 1, 2
     - Fast command, one per cycle while ``fc_valid`` is high
   * - ``s_axi_*``
     - in/out
     - 32-bit address and data
     - AXI4-Lite target, all five channels; ``awprot`` and ``arprot`` are ignored
   * - ``out_data``
     - out
     - 4 x 16
     - Output lanes
   * - ``out_valid``
     - out
     - 4
     - High on each used output lane during a frame
   * - ``out_sof``, ``out_eof``
     - out
     - 1, 1
     - High in the first and the last cycle of a frame
   * - ``trig_valid``, ``trig_bits``, ``trig_bx``
     - out
     - 1, 2, 12
     - Trigger decision of one crossing

Reset
-----

``rst_n`` asserts the internal reset at once. The internal reset releases on the
second rising edge of ``clk`` after ``rst_n`` rises, so the earliest transfer
that any port can accept is at the third rising edge. While the internal reset
is asserted, every READY and VALID output is low, ``out_valid``, ``out_sof``,
``out_eof`` and ``trig_valid`` are low, and lane words and fast commands are
ignored. There is one clock domain, and ``rst_n`` resets all of it.

Reset returns every register to its reset value, puts every lane in word hunt,
starts the schedule at phase 0 of BX 0 with the orbit counter at 0, makes bank
0 the active bank, and clears both weight banks. Each lane takes the word of the
first cycle after the release, sampled at the third rising edge, as its first
candidate header. The banks are cleared by an init engine that writes zero
words (whose check bits are also zero) to every word in 10 cycles after the
release. Weight-bank accesses that arrive before it
finishes are accepted and answered after it. Other registers can be accessed
from the first cycle. After a reset the link behaves as after a link-reset: the
alignment runs once every enabled lane has locked.

Input lanes
-----------

Each lane carries ten 16-bit words per crossing.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Header: bits 15:12 alignment pattern ``0xA``, bits 11:0 the sender's BX
   * - 1 to 8
     - Energies of channels ``8*lane + 0`` to ``8*lane + 7``, unsigned
   * - 9
     - CRC-16 over words 0 to 8

Every CRC in this block is CRC-16 with polynomial 0x1021, initial value 0xFFFF,
words fed most significant bit first, no reflection and no final XOR.

Word lock
~~~~~~~~~

A lane in hunt tests one candidate header position at a time. A frame is good
when its pattern and CRC are correct, no word of it was lost, and its BX is one
higher than the previous frame's, with ``ORBIT_LEN-1`` followed by 0
(``ORBIT_LEN`` is 3564). The previous frame's BX is the header BX of the last
frame with a good pattern and CRC and no lost word, or one more than the
previous reference after a frame without them. The first frame at a candidate
position counts as good on pattern and CRC alone. A bad frame in hunt moves
the candidate one word later. A frame's verdict falls two cycles after its CRC
word is on ``lane_data``. The lane locks after ``LOCK_GOOD`` consecutive good
frames and returns to hunt after ``LOCK_BAD`` consecutive bad frames, counting
one lock loss. A frame takes the lock state that the previous frame's verdict
left, even where that verdict falls after its header. Hunt resumes at the
current word position. A word slip therefore costs a lane ``LOCK_BAD`` frames
and a relock at the new position.

A link-reset returns every lane to hunt in the first cycle R of the full period
at which it takes effect. Frames whose CRC word arrives before R are judged as
usual, and their verdicts count. Frames whose CRC word arrives at R or later
are judged in hunt. The frame in flight at R (header before R, CRC word at R or
later) is never used and never counted in ``CRC_ERR`` or ``ALIGN_ERR``, but it
can be the first good frame at the candidate position.

Alignment
~~~~~~~~~

Alignment decides when each crossing is read out of the deskew buffer. It runs
after reset and after a link-reset once every enabled lane is locked, and at
each resync with the lanes that are enabled and locked at that time. These
lanes are the participants, and a lane enabled after that does not join them.
A participant disabled before it delivers frame B leaves the measurement for
good, with offset 255. A participant that has delivered frame B keeps its
offset when it is disabled. A frame counts with the enables of its verdict
cycle.

1. The target crossing B is the BX of the first good frame seen on any
   participating lane, plus five. Here a good frame is one with a correct
   pattern and CRC, no lost word and the locked state (see Word lock). After
   a reset or a link-reset, the first good frame is the first whose CRC word
   arrives after the CRC word of the frame that locked the last enabled lane.
   When the alignment waits for the lanes to lock and a ``LANE_EN`` write
   leaves every enabled lane locked, the first good frame is the first whose
   verdict comes in the cycle E in which the write takes effect, or later. At
   a resync it is the first whose CRC word arrives in the last cycle before
   the period start at which the resync takes effect, or later. When several
   lanes qualify in one cycle, the lowest lane is taken.
2. Each participating lane's CRC word of its good frame with BX B is timed. The
   latest of them is the crossing's last input word.
3. The schedule is moved so that this word falls at phase 9 of the full period
   of crossing B (see Moving the schedule). Lanes that have not delivered
   frame B within 50 cycles of the first one are left out of the measurement,
   and the request then reaches the timing unit 53 cycles after the first CRC
   word of frame B. If no lane delivers frame B within 101 cycles of the first
   good frame's CRC word, the measurement starts again. Its first good frame
   is then the first whose CRC word arrives 102 or more cycles after that of
   the first good frame before it, and a frame B whose CRC word came before
   that frame does not count. When a ``LANE_EN`` write that takes effect in
   cycle E leaves out the last participant still waiting for frame B, the
   request reaches the timing unit three cycles after the latest CRC word of
   frame B or in cycle E+1, whichever is later.

A resync that finds no enabled lane locked waits, as after a link-reset, for
every enabled lane to lock, and so does an alignment that has no participant
left.

Suppose a resync or link-reset takes effect at period start R while a
measurement runs. If the measurement's request reaches the timing unit by R+1,
as it does when its latest frame B has its CRC word at R-2 or earlier, the
request is still made and applied. A measurement that would end later is given
up, and the new alignment takes over.

Each lane's offset is the number of cycles by which its CRC word of frame B
came before the latest one. A lane is in the window when its offset is at most
40. Offsets and window results stay readable until the next alignment. A lane
left out of an alignment reads offset 255 and out of the window, and before the
first alignment every lane reads offset 0.

The aligned bit (bit 1 of the global ``STATUS`` and bit 16 of the link
``STATUS``) is 0 from reset until the first alignment's request reaches the
timing unit, and 1 from that cycle. A resync or link-reset that takes effect at
period start R clears it from R+1 until its own alignment's request reaches the
timing unit. An orbit-zero does not change it.

Lane verdicts
~~~~~~~~~~~~~

A locked lane's frame with BX b is accepted when its header arrives in the
period of crossing c with ``j = (b - c) mod ORBIT_LEN`` at most 4. Added cycles
belong to the period before them. A frame is used for crossing b when all of
these hold:

* it was accepted, its pattern and CRC are correct, no word of it was lost and
  its CRC word arrives by phase 9 of the full period of crossing b,
* the period that comes j periods after the period of c, counting short
  periods, is a full period of crossing b,
* no deskew clear drops it (see Deskew clear).

A lane gives a crossing at most one frame. Once a frame is used, a later frame
of that lane for the same crossing, good or bad, changes nothing.

In steady running the period j periods later is always the one of crossing b.
The second condition only drops frames of crossings that get a short period and
frames that straddle a change of the BX sequence. The BX sequence matters for
the lock only. For each full period, an enabled lane whose frame for that BX was
not used (the lane is unlocked, the frame was out of the window or late, had a
bad CRC, a lost word, was dropped or never came) contributes zero energies and
sets its bit in the lane error mask. A disabled lane contributes zeros and
leaves its bit clear. Lane error mask bits above N-1 are zero.

Schedule and latency
--------------------

The block runs a schedule of periods, one per crossing. A full period lasts ten
cycles, phases 0 to 9, and its crossing is read out of the deskew buffer and
processed. After an alignment, phase 9 of the full period of crossing b is the
cycle in which the latest lane's CRC word of b arrives. A short period lasts
two cycles, which read phases 8 and 9. Its crossing is not processed and gets a
short frame. Short periods occur only when a move puts the schedule earlier.
Between periods the schedule can hold added cycles, in which the phase reads 9.

Every period produces exactly one frame, and frames leave in period order. The
last word of a frame leaves exactly **L = 62** cycles after the last cycle of
its period, in every mode, lane count and data pattern. A full frame occupies
the ten cycles ending there, so its last word leaves L cycles after the latest
lane's CRC word of its crossing. A short frame occupies two cycles and starts
in the cycle after the frame before it ends. Consecutive full frames are ten
cycles apart except across a move.

Moving the schedule
~~~~~~~~~~~~~~~~~~~

An alignment asks for a new schedule, in which phase 9 of the full period of
crossing B falls on the cycle of the latest lane's CRC word of B and each
crossing follows ten cycles after the one before. The request reaches the
timing unit three cycles after that CRC word and stays pending until it is
applied. A new request replaces a pending one. The current period always ends
normally.

At the last cycle of a period, and in every added cycle, a pending request is
compared with the requested schedule as it stands in the next cycle, at
crossing b and phase p. With c the crossing after the current one, the first
rule that holds decides the next cycle:

1. b = c and p = 0. The full period of c starts, and the request is applied.
2. ``(b - c) mod ORBIT_LEN`` is at most 4, and the current cycle is the last
   cycle of a period (not an added cycle). The short period of c starts.
3. p = 0. The full period of b starts, and the request is applied. If b
   differs from c, the BX sequence has changed.
4. None of these. The next cycle is an added cycle.

Without a pending request, the full period of c starts after the last cycle of
a period.

A move to a later schedule therefore stretches the gap between two full periods
by 1 to 9 added cycles. A move to an earlier schedule by up to 49 cycles gives
short periods to the crossings that no longer fit, and the full periods after
them are on the requested schedule, at the exact latency L. Such a move skips
no crossing and leaves the BX sequence alone. The table shows the outcome when
the latest lane's CRC word of every crossing arrives d cycles earlier or later
than the running schedule expects. P is the crossing of the current period and
T its last cycle. The short period of crossing P+i occupies cycles T+2i-1 and
T+2i.

.. list-table::
   :header-rows: 1

   * - Move
     - Short periods
     - Added cycles
     - First full period
   * - later by 1
     - none
     - T+1
     - P+1 from T+2
   * - later by 9
     - none
     - T+1 to T+9
     - P+1 from T+10
   * - earlier by 1
     - P+1
     - T+3 to T+9
     - P+2 from T+10
   * - earlier by 9
     - P+1, P+2
     - T+5 to T+11
     - P+3 from T+12
   * - earlier by 10
     - P+1, P+2
     - T+5 to T+10
     - P+3 from T+11
   * - earlier by 25
     - P+1 to P+4
     - T+9 to T+15
     - P+5 from T+16
   * - earlier by 39
     - P+1 to P+5
     - T+11
     - P+6 from T+12
   * - earlier by 49
     - P+1 to P+7
     - T+15 to T+21
     - P+8 from T+22

A change of the BX sequence (rule 3 with b different from c) sets the realign
flag in the frame of the new full period, and ``SKIPS`` counts
``(b - c) mod ORBIT_LEN``, except that a period which repeats the current
crossing (b one below c) counts nothing. A move to a schedule more than 49
cycles earlier and a move to one ten or more cycles later change the BX
sequence. The first alignment after reset follows the same rules, so it changes
the BX sequence only when it asks for such a move. Frames whose crossings were
already being processed at the move are sent at their normal time.

A request that meets rule 1 at phase 9 of a full period matches the running
schedule and is no move. It is not counted in ``ALIGNS``, it does not block a
cutoff, and the period it starts counts as reached by counting. ``ALIGNS``
counts every other applied request.

Fast commands
~~~~~~~~~~~~~

Commands take effect at the start (phase 0) of the next full period. Short
periods and added cycles do not apply them, so a command that arrives during a
move waits for the first full period on the new schedule.

.. list-table::
   :header-rows: 1

   * - ``fc_cmd``
     - Command
     - Effect
   * - 0
     - orbit-zero
     - The next full period is BX 0. If the counter would not have been 0, the
       orbit-zero miss counter counts one and the frame carries the realign
       flag.
   * - 1
     - resync
     - Clears the orbit counter and the deskew buffer and repeats the alignment
       with the locked lanes. Weights and registers are untouched, and frames
       keep flowing.
   * - 2
     - link-reset
     - Every lane returns to hunt, the orbit counter and the deskew buffer are
       cleared, and the alignment runs again once every enabled lane has
       locked.
   * - 3
     - bank-swap
     - Arms a weight-bank swap, as a write of 1 to ``SWAP`` does.

The orbit counter counts the periods, full or short, that start with BX 0, and
is 32 bits wide. A resync or link-reset clears it at the start of the full
period at which it takes effect. When that period starts with BX 0, the clear
wins.

Deskew clear
~~~~~~~~~~~~

A resync or a link-reset clears the deskew buffer at the first cycle R (phase
0) of the full period at which it takes effect. Whether a lane frame survives
depends only on the cycle in which its CRC word arrives at the lane input:

* Crossings whose period ended before R have taken their lane frames already
  and are not affected. This includes a crossing whose phase 9 is at R-1, which
  still takes the frames whose CRC word arrives in that cycle.
* A crossing whose period starts at R or later uses only lane frames whose CRC
  word arrives at R or later. Older frames are dropped.

After a resync the locked lanes stay locked, so the crossings just after R lose
exactly the lanes whose CRC word of that crossing came before R. After a
link-reset every lane is in hunt from R, so every enabled lane is flagged until
it has locked again. A clear sets no realign flag, and every crossing keeps its
frame at its normal time.

For example, take crossing P with phase 9 at R-1 and four enabled lanes whose
CRC words come 0, 8, 15 and 33 cycles before phase 9 of each crossing (lanes 0
to 3). A resync takes effect at R, and the schedule is not moved yet.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Phase 9
     - Lanes used
     - Lanes flagged in the error mask
   * - P
     - R-1
     - 0 to 3
     - none
   * - P+1
     - R+9
     - 0, 1
     - 2, 3
   * - P+2
     - R+19
     - 0 to 2
     - 3
   * - P+3
     - R+29
     - 0 to 2
     - 3
   * - P+4
     - R+39
     - 0 to 3
     - none

Processing
----------

Calibration and quantization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each energy is calibrated with its channel's pedestal P (16 bits) and gain G
(12 bits, 256 is unity)::

   E = min(65535, (max(raw - P, 0) * G + 128) >> 8)

The module sum S (22 bits) is the sum of the calibrated energies of all lanes
without an error. The shared exponent is::

   e = clamp(bitlen(S) - 7 - QOFFSET, 0, 15),   bitlen(0) = 0

and each activation is ``a = min(127, rhe(E / 2^e))``, where ``rhe`` rounds half
to even. The saturation flag of the crossing is set when any activation was
limited to 127. It is zero in bypass modes.

Channel occupancy is the fraction of the channels of a crossing whose
activation a is nonzero, averaged over the crossings in question. A channel
with energy that the shared exponent rounds to zero does not count, so the
occupancy is what the encoder array sees. For example, a crossing with one
channel at E = 20,000 and the other 63 at E = 100 has S = 26,300 and, with
QOFFSET 0, e = 8. The 63 small energies quantize to 0, and the occupancy of
that crossing is 1/64 (1.6%).

Encoder
~~~~~~~

With activations a[i] (i below the channel count), weights W1[j][i] and
W2[k][h], all signed INT8::

   acc1[j] = sum_i W1[j][i] * a[i]          j = 0..31
   h[j]    = rq(acc1[j], layer-one bias word j)
   acc2[k] = sum_h W2[k][h] * h[h]          k = 0..latent-1, h = 0..31
   z[k]    = rq(acc2[k], layer-two bias word k)

The sums are exact. A bias word holds a signed 24-bit bias B, an unsigned
16-bit multiplier M, a 5-bit shift R and a ReLU enable. Requantization is::

   t     = sat24(acc + B)                      signed 24-bit saturation
   t     = (relu and t < 0) ? 0 : t
   rq    = sat8(rhe(t * M / 2^R))              result in -128..127

where ``rhe`` rounds the exact quotient half to even.

The score is ``sum_k z[k]^2`` over the latent values (20 bits). The high
trigger bit is set when the score is at least ``THR_HI``. A crossing passes the
low threshold when its score is at least ``THR_LO``, and its low trigger bit is
set when it passes and it is selected. Selection does not depend on the data: a
counter counts encoder-mode crossings modulo ``PRESCALE`` and selects the
crossing on which it reads 0 (``PRESCALE`` 0 and 1 select every crossing). The
counter starts at 0 after reset. When ``PRESCALE`` is lowered to a value at or
below a nonzero running count, the next encoder crossing is not selected and
returns the count to 0, so the crossing after it is the first one selected. ``CNT_HI`` and ``CNT_LO`` count the crossings
that set the high bit and that pass the low threshold. In bypass modes the
trigger bits are zero and the counters and the selection counter do not move.

Bypass formats
~~~~~~~~~~~~~~

In zero-suppression mode a channel is a hit when its calibrated energy is
greater than ``ZS_THR``. In top-12 mode the twelve largest calibrated energies
are kept in descending order, equal energies ordered by lower channel first.

Weight store
------------

Each bank holds 40 slices of 72-bit Hsiao SECDED words (64 data bits in bits
63:0, check bits in 71:64). The check matrix has, for data bit d, the column
number d of this list: all 56 three-of-eight check-bit combinations in
lexicographic order (first {0,1,2}, then {0,1,3}, ...), then the eight
five-bit columns {i, i+1, i+2, i+3, i+4} mod 8 for i = 0..7. Check bit r is
the parity of the data bits whose column contains r. A zero word has zero check
bits.

Weight slice ``s = 4*r + g`` (row r 0..7, column group g 0..3) holds ten words.
Byte k (bits 8k+7:8k) of word w is:

* for w below channels/8: ``W1[8g + k][8w + r]``
* for w = 8 + c (c = 0, 1) and g < 2: ``W2[8g + k][16c + r]``
* for w = 8 + c and g >= 2: ``W2[8(g-2) + k][16c + 8 + r]``

Bias slice ``32 + l`` (l = 0..7) holds six words. Word w below 4 is the bias
word of layer-one output ``8w + l``, and words 4 and 5 are those of layer-two
output ``8(w-4) + l``. A bias word has the bias in bits 23:0, the multiplier in
39:24, the shift in 44:40 and the ReLU enable in bit 45. Bits 63:46 are stored
and ignored.

A word is mapped when the build uses it: weight words below channels/8, weight
words 8 and 9 of groups whose first output is below the latent count, bias
words 0 to 3, and bias words 4 and 5 whose output is below the latent count.
Other word addresses answer DECERR.

Every word the array reads is corrected on the way. A single-bit error is
written back corrected and counted once in the bank's correction counter. An
uncorrectable word is counted in the bank's uncorrectable counter at every
read (the array's, the scrubber's, and the read of a slow-control access), is
not written back, and sets the weight flag of the crossing whose operand asked
for the read. Reads forced by the refresh or by a slow-control capture do not
set the flag. Every 64th full crossing reads every mapped word of the active bank, whatever
the activations. A background scrubber reads one word of the shadow bank every
``SCRUB`` cycles (both banks in bypass modes), with the same correction and
counting. With the reset value of ``SCRUB`` a pass takes under 100 crossings.

Bank swap
~~~~~~~~~

Bank 0 is active after reset. A swap is armed by the bank-swap command or by a
write of 1 to ``SWAP``, and it takes effect at the next natural orbit wrap. Its
cutoff C is phase 9 of a full period with BX ``ORBIT_LEN-1`` that was reached
by counting, with no resync or link-reset command arrived in the cutoff's
period up to C and no schedule move due. An orbit-zero that arrives there
finds the counter at 0 and blocks nothing. The first full period after a move
or an orbit-zero is not reached by counting, and a short period is never a
cutoff.
The crossing of the period after the cutoff is the first to use the new bank.
The old bank is draining until the last crossing before the swap has finished
its layer two and requantization, and then becomes the shadow bank.

On a running schedule, the cutoff is the cycle in which the latest lane's CRC
word of crossing ``ORBIT_LEN-1`` arrives, and the last word of that crossing's
frame leaves in cycle C+L (C+62). Cycles below are counted from C.

A swap armed after the cutoff waits for the next wrap. A bank-swap command takes
effect, like every command, at the next full period start, so a command that
arrives in the period of the cutoff, up to and including cycle C, is folded
into that swap. A ``SWAP`` write arms the swap two cycles after its pass cycle
(defined below). A ``SWAP`` write passed in cycle C-2 or earlier therefore
belongs to the swap at C, and one passed in C-1 or later arms the next wrap.
A command folded into the swap at C never shows as swap pending.

The old bank is released after cycle D, the 43rd cycle after C that belongs
to a full period (C+1 is the first that counts). Added cycles and the two
cycles of each short period are not counted. Without a move D is C+43, and
every added or short-period cycle between C and D makes it one cycle later,
because a move delays the last reads of the crossings before the swap by at
most that much. The draining bit of the weight store STATUS
reads 1 for pass cycles C+1 to D, and the new roles apply from pass cycle
D+1. This rule holds in every build and mode, whatever the encoder clock does.

For example, take a move to a later schedule whose request reaches the timing
unit during the first period on the new bank and adds nine cycles, C+11 to
C+19. D is then C+52. A STATUS read passed in C+52 returns draining 1, and one
passed in C+53 returns draining 0. A move to an earlier schedule in the same
place that gives four short periods, C+11 to C+18, and no added cycle
gives D = C+51.

Every crossing read out of the deskew buffer up to and including the cutoff's
own crossing (the crossings before the swap) reads only the old bank, and
every later crossing reads only the new bank, whatever ``MODE`` and ``CLK_EN``
writes take effect in the meantime. None of those writes moves D. For example,
take a cutoff in a bypass mode with the encoder clock off, followed by a
``CLK_EN`` write that sets bit 2 and a ``MODE`` write into encoder mode. If the
``MODE`` write takes effect from C+1 to C+5, the cutoff's own crossing (read
out at C+5) is an encoder crossing. It is computed with the old bank, and the
release at D comes after its last reads. If the ``MODE`` write takes effect at
C+6 or later, the first encoder crossing comes after the cutoff and uses the
new bank. A crossing whose frame is not defined because the encoder clock
started or stopped while it was held (see ``CLK_EN`` written while the units
run) still reads only the bank of its own side of the swap, so no crossing
mixes banks and none reads a released bank.

Pass cycle
^^^^^^^^^^

A bank write is checked against the bank roles, and a STATUS read takes its
value, in the cycle in which the decoder passes the request to its register
child. We call this the pass cycle. The child of both banks and of 0x2000 to
0x23FF is the weight store, and the child of the global, timing or link STATUS
is the global, timing or link register file. With both order queues empty, a
read is passed one cycle after its AR handshake, and a write two cycles after
the later of its AW and W handshakes.

Under traffic, the pass cycle of a request is the first cycle that meets all
three conditions:

1. It is at least one cycle after the AR handshake of a read, or at least two
   cycles after the later of the AW and W handshakes of a write.
2. It is later than the pass cycle of the previous request of the same
   direction, whatever that request's target. A request with any of bits
   31:16 set or outside every region has no child and is passed in the first
   cycle that meets conditions 1 and 2. A request inside a region goes to that
   region's child, which answers DECERR where the region holds no register or
   bit 1 or 0 is set.
3. The child has room. The weight store holds four requests per direction and
   has room once the response of its fourth-previous request of that direction
   has appeared, in this cycle or earlier. Every other register child holds one
   request per direction and has room once the response of its previous
   request appears in the next cycle or has appeared earlier.

A response appears in the first cycle in which RVALID or BVALID is high with
it. Writes are passed in the order of their AW handshakes, and reads in the
order of their AR handshakes.

Writes at a swap
^^^^^^^^^^^^^^^^

A bank write is checked against the bank roles of its pass cycle P. For a write
to the shadow bank of a swap with cutoff C, the outcome is:

.. list-table::
   :header-rows: 1

   * - Pass cycle P
     - Later of the AW and W handshakes, queues empty
     - Response
     - Bank word
   * - C-1 or earlier
     - C-3 or earlier
     - OKAY
     - Written before the first crossing on the new bank reads it
   * - C or later
     - C-2 or later
     - SLVERR
     - Unchanged

The OKAY row applies where the rules of Slow-control access allow the write at
all. A write with partial strobes to an uncorrectable word, for example, ends
in SLVERR whenever it is passed. Every bank write passed from C to D ends in
SLVERR, whichever bank it addresses. A write passed in D+1 or later is answered
under the new roles, so the old active bank takes writes again as the shadow
bank. In the example above with D = C+52, a write to the old active bank passed
in C+52 ends in SLVERR, and one passed in C+53 ends in OKAY.

The B handshake does not change the outcome of the write. It only decides when
later requests find room. With empty queues, a write that ends in SLVERR
appears on B two cycles after its pass cycle. One that ends in OKAY appears
once the maintenance pipeline has written the word, six to eight cycles after
its pass cycle, depending on scrub and read traffic inside the weight store.

For example, take a write to the shadow bank whose AW and W handshakes are
both in cycle C-3. With empty queues it is passed in C-1 and ends in OKAY. If
the weight store still holds four earlier writes, the oldest of which appears
on B in cycle C, the write is passed in C and ends in SLVERR.

STATUS reads at a swap
^^^^^^^^^^^^^^^^^^^^^^

A read of the global, timing or weight store STATUS returns the values of its
pass cycle X. Swap pending, the active bank and draining change together, from
X = C to X = C+1, in all three registers. The table gives the outcome for each
AR handshake cycle T with empty queues (X = T+1) and for a swap armed before X.
Under traffic, the row is chosen by X instead.

.. list-table::
   :header-rows: 1

   * - AR handshake T
     - Pass cycle X
     - Swap pending
     - Active bank
     - Draining
     - Timing phase
   * - C-2 or earlier
     - C-1 or earlier
     - 1
     - old
     - 0
     - phase of X
   * - C-1
     - C
     - 1
     - old
     - 0
     - 9
   * - C
     - C+1
     - 0
     - new
     - 1
     - 0
   * - C+1 to D-1
     - C+2 to D
     - 0
     - new
     - 1
     - phase of X
   * - D or later
     - D+1 or later
     - 0
     - new
     - 0
     - phase of X

Swap pending reads 1 again from two cycles after the pass cycle of a ``SWAP``
write passed in C-1 or later, or from phase 0 of the full period at which a
later bank-swap command takes effect.

Slow-control access
~~~~~~~~~~~~~~~~~~~

Bank words are accessed as 32-bit halves: bank 0 at 0x8000 and bank 1 at
0xA000, plus ``slice*0x80 + word*8 + half*4`` (half 0 is bits 31:0).

* A read returns the corrected half with OKAY. An uncorrectable word returns
  its raw half with SLVERR and counts as a detection.
* A write merges its byte strobes into the corrected word, re-encodes it and
  writes it back. A single-bit error found on the way is counted once.
* A write to the active or to the draining bank ends in SLVERR and changes
  nothing.
* A write with partial strobes to an uncorrectable word ends in SLVERR and
  changes nothing. A write with all strobes to one half of an uncorrectable word
  is held in a staging register and answered OKAY, and the word stays
  uncorrectable. When the other half of the same word is then written with all
  strobes, the word is written from the two halves with new check bits. A
  staged half is dropped when a full-strobe half of another uncorrectable word
  is staged.
* Reads of the active bank in encoder mode are answered from the array's own
  corrected read of that word, which is forced if the operand would skip it.

Output frames
-------------

The output lane count n (2, 3 or 4) and the mode are sampled when a crossing is
read out of the deskew buffer and apply to its whole frame. A full frame has
10n words. Word i is sent in frame cycle ``i / n`` on lane ``i mod n``, so the
header is on lane 0 in the first cycle and the CRC on lane n-1 in the last.
``out_valid`` is high on lanes 0 to n-1 in every cycle of a frame, and
lanes n to 3 are idle with ``out_valid`` low and ``out_data`` zero. Between
frames every lane is idle.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - 15:12, 11:0
     - Sync pattern ``0x5``, BX
   * - 1
     - 15:8
     - Lane error mask
   * - 1
     - 7:6, 5:4
     - Mode, n - 2
   * - 1
     - 3, 2, 1, 0
     - Weight uncorrectable, truncation, saturation, realign
   * - 2 to 10n-2
     -
     - Payload of the mode, zero-padded
   * - 10n-1
     -
     - CRC-16 over words 0 to 10n-2

Encoder payload, in every lane count:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 2 to 9
     - Latent pairs: word 2+k holds z[2k+1] in bits 15:8 and z[2k] in 7:0;
       values at or above the latent count are zero
   * - 10
     - Score bits 15:0
   * - 11
     - Bits 15:14 trigger (high, low), 13:10 exponent, 3:0 score bits 19:16
   * - 12
     - Module sum bits 15:0
   * - 13
     - Module sum bits 21:16 in bits 5:0

Zero-suppression payload: word 2 holds the number of hits (0 to 64, including
any that were cut), words 3 to 6 the hit map
(word 3 bit k is channel k, word 4 bit k channel 16+k, and so on), and words 7
onward the energies of the hits in channel order. A frame holds at most
10n - 8 energies (12, 22 or 32). When there are more hits, the rest are cut and
the truncation flag is set.

Top-12 payload: words 2 to 13 hold the twelve energies in descending order, and
words 14 to 18 hold their channel numbers, six bits each, entry k in bits
6k+5:6k of the 80-bit value formed by words 18 (most significant) down to 14.

The weight uncorrectable flag is set when an uncorrectable weight or bias word
was read for the crossing. It is zero in bypass modes.

Short frames
~~~~~~~~~~~~

A crossing with a short period gets a short frame of 2n words in two cycles.
Its words are placed as in a full frame, and n is the lane count of the frame
before it. Mode 3 in word 1 marks the frame as short, and no full frame
carries that value.

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Sync pattern ``0x5`` in bits 15:12, BX in bits 11:0
   * - 1
     - Mode 3 in bits 7:6, n - 2 in bits 5:4, all other bits zero
   * - 2 to 2n-2
     - Zero
   * - 2n-1
     - CRC-16 over words 0 to 2n-2

.. list-table:: Short frame of BX 5
   :header-rows: 1

   * - n
     - First cycle, lanes 0 to n-1
     - Second cycle, lanes 0 to n-1
   * - 2
     - 0x5005, 0x00C0
     - 0x0000, 0x7B24
   * - 3
     - 0x5005, 0x00D0, 0x0000
     - 0x0000, 0x0000, 0x3117
   * - 4
     - 0x5005, 0x00E0, 0x0000, 0x0000
     - 0x0000, 0x0000, 0x0000, 0x63E9

A short crossing never reaches the datapath. It is not seen by the prescaler's
selection counter, ``CNT_HI``, ``CNT_LO`` or the weight refresh, and it reads
no weight.

Trigger port
~~~~~~~~~~~~

For every frame, ``trig_valid`` is high for one cycle together with the frame's
first word, with ``trig_bits`` (bit 1 high, bit 0 low) and ``trig_bx`` equal to
the frame's bits and BX. Both are zero while ``trig_valid`` is low. A short
frame has no trigger bits, so ``trig_bits`` reads zero with it.

Register map
------------

The low 16 address bits are decoded. All registers are 32 bits wide and word
aligned, and an address with bit 1 or 0 set answers DECERR. Addresses inside a
region that hold no register answer DECERR. Per-lane registers exist for lanes
0 to N-1, and ``PED`` and ``GAIN`` for the build's channels. The others answer
DECERR.

RW registers honour the byte strobes. A write with partial strobes merges into
the register's latest written value, even before that write is in effect. Bits
outside a field are ignored on write and read 0. A write to a read-only
register ends in SLVERR and changes nothing. A counter is cleared by any write
to it (OKAY). An event within one cycle of the clear's E (see Where requests
meet) may be counted or lost. Counters saturate at 0xFFFFFFFF.

.. list-table:: Regions
   :header-rows: 1

   * - Base
     - Size
     - Region
   * - 0x0000
     - 0x400
     - Global
   * - 0x0400
     - 0x400
     - Upset counters
   * - 0x0800
     - 0x400
     - Timing
   * - 0x1000
     - 0x400
     - Link
   * - 0x1400
     - 0x400
     - Calibration
   * - 0x1800
     - 0x400
     - Trigger and bypass
   * - 0x2000
     - 0x400
     - Weight store control
   * - 0x8000, 0xA000
     - 0x2000 each
     - Weight banks 0 and 1

.. list-table:: Global
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x53414531
     -
   * - 0x004
     - BUILD
     - RO
     - build
     - 31:24 version (1), 23:16 accumulator width, 15:8 latent, 7:0 channels
   * - 0x008
     - MODE
     - RW
     - 0
     - 1:0 mode: 0 encoder, 1 zero suppression, 2 top-12. A write of 3 ends in
       SLVERR and changes nothing. Each crossing uses the mode in effect at
       its read-out.
   * - 0x00C
     - OUT_LANES
     - RW
     - 2
     - 2:0 output lanes, 2 to 4. Other values end in SLVERR and change nothing.
       Each full frame uses the count in effect at its crossing's read-out.
   * - 0x010
     - LANE_EN
     - RW
     - all lanes
     - 7:0 input lane enables. Bits at or above N read 0. The lane error
       mask of a crossing uses the enables in effect at its read-out, and the
       alignment uses them as given in Alignment.
   * - 0x014
     - CLK_EN
     - RW
     - 0x1F
     - Clock enables of calibration, deskew, encoder, trigger and bypass (bits
       0 to 4). The encoder and trigger are also gated in bypass modes and the
       bypass unit in encoder mode, from 102 cycles after the mode write takes
       effect. Software clears a bit only while its unit is idle.
   * - 0x018
     - SWAP
     - RW
     - 0
     - A write with bit 0 set arms a bank swap. Reads return 0.
   * - 0x01C
     - STATUS
     - RO
     - 0
     - 0 weight init done, 1 aligned (see Alignment), 2 swap pending, 3 active
       bank
   * - 0x020
     - SCRATCH
     - RW
     - 0
     - 31:0 free for software

Upset counters (0x0400 + 4u, counters) count the cycles in which a voter of unit
u saw its copies disagree: 0 global, 1 timing, 2 link, 3 calibration, 4
deskew, 5 quantization, 6 encoder, 7 weight store, 8 requantization, 9
trigger, 10 bypass, 11 formatter, 12 slow-control decoder.

.. list-table:: Timing (0x0800)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - BX
     - RO
     - 11:0 BX of the current period
   * - 0x004
     - ORBIT
     - RO
     - 31:0 orbit counter
   * - 0x008
     - STATUS
     - RO
     - 3:0 phase, 4 swap pending
   * - 0x00C
     - OZ_MISS
     - counter
     - Orbit-zero commands that found the counter elsewhere
   * - 0x010
     - ALIGNS
     - counter
     - Applied schedule moves (see Moving the schedule)
   * - 0x014
     - SKIPS
     - counter
     - Crossings skipped by changes of the BX sequence

.. list-table:: Link (0x1000)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - LOCK_GOOD
     - RW
     - 4
     - 3:0 good frames to lock (0 acts as 1)
   * - 0x004
     - LOCK_BAD
     - RW
     - 4
     - 3:0 bad frames to unlock (0 acts as 1)
   * - 0x008
     - STATUS
     - RO
     - 0
     - 7:0 locked lanes, 15:8 lanes in the window, 16 aligned (see Alignment)
   * - 0x100 + 0x20l
     - L_STATUS
     - RO
     - 0
     - 0 locked, 1 in the window
   * - 0x104 + 0x20l
     - CRC_ERR
     - counter
     - 0
     - Frames of the locked lane with a bad CRC or a lost word
   * - 0x108 + 0x20l
     - LOCK_LOSS
     - counter
     - 0
     - Returns from lock to hunt after ``LOCK_BAD`` bad frames. A link-reset is
       not counted, but the verdicts of frames whose CRC word arrives before it
       are
   * - 0x10C + 0x20l
     - ALIGN_ERR
     - counter
     - 0
     - Frames of the locked lane with a good pattern and CRC and no lost word
       that fall outside the window
   * - 0x110 + 0x20l
     - OFFSET
     - RO
     - 0
     - 7:0 offset at the last alignment, in cycles

.. list-table:: Calibration (0x1400)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000 + 4ch
     - PED
     - RW
     - 0
     - 15:0 pedestal of channel ch
   * - 0x100 + 4ch
     - GAIN
     - RW
     - 256
     - 11:0 gain of channel ch
   * - 0x200
     - QOFFSET
     - RW
     - 0
     - 3:0 exponent offset

.. list-table:: Trigger and bypass (0x1800)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - THR_HI
     - RW
     - 0xFFFFF
     - 19:0
   * - 0x004
     - THR_LO
     - RW
     - 0xFFFFF
     - 19:0
   * - 0x008
     - PRESCALE
     - RW
     - 1
     - 15:0
   * - 0x00C
     - CNT_HI
     - counter
     - 0
     -
   * - 0x010
     - CNT_LO
     - counter
     - 0
     -
   * - 0x014
     - ZS_THR
     - RW
     - 0
     - 15:0 zero-suppression threshold

.. list-table:: Weight store control (0x2000)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - STATUS
     - RO
     - 0
     - 0 active bank, 1 swap pending, 2 draining, 3 init done
   * - 0x004
     - SCRUB
     - RW
     - 2
     - 15:0 cycles per scrubbed word (0 acts as 1)
   * - 0x008, 0x00C
     - CORR0, CORR1
     - counter
     - 0
     - Corrected words of bank 0 and 1
   * - 0x010, 0x014
     - DED0, DED1
     - counter
     - 0
     - Uncorrectable detections of bank 0 and 1

Slow control
------------

The target follows the ordered-response AXI4-Lite contract.

* AW and W may arrive in either order and on different cycles. Each has one
  holding register and is not accepted again while it is occupied.
* Reads and writes have separate order queues of four. ARREADY is low while the
  read queue is full, and AWREADY and WREADY are low while the write queue is
  full.
* Responses return in acceptance order, writes in the order their address and
  data pairs completed. RVALID, RDATA and RRESP, and BVALID and BRESP, stay
  stable while the master's READY is low.
* An address with any of bits 31:16 set, or outside every region, completes
  with DECERR in its place in the queue. A DECERR read returns zero data.
* Reads and writes are independent. A read and a write of the same address that
  are outstanding together may be served in either order.
* Reset clears both queues and any half-captured write.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A counter clear and an event of that counter
     - The event is counted or lost as given for counters under Register map.
   * - MODE, OUT_LANES or LANE_EN written while crossings are in flight
     - A crossing is read out of the deskew buffer in the fifth cycle after
       phase 9 of its full period (T+5 for phase 9 at T). Short periods and
       added cycles have no read-out. Each crossing uses the values in effect
       at its read-out, and its frame shows them.

       Let H be the handshake cycle of the write's AW or W, whichever is
       later (the same cycle when both are accepted together). The write is
       passed to the global register file in a cycle D and is in effect from
       cycle E = D+1. With both decoder queues empty, D = H+2 and E = H+3, so
       the first crossing with the new value is the first full period whose
       phase 9 is at H-2 or later. The table below gives it for each phase of
       H. The response follows, with BVALID high from D+2 at the earliest
       (H+4 with empty queues), so E always comes before the B handshake.
   * - A write to the global register file behind earlier writes
     - Every write enters the write queue in cycle H+1. D is the first cycle
       from H+2 on in which both of these hold:

       * every earlier write has been passed to its own register file. The
         decoder passes at most one write per cycle, in acceptance order, and
         a write to another file waits until that file accepts it.
       * the global file holds no write response, or hands the one it holds
         to the B output register in that cycle. It hands it on when that
         write is the oldest one whose response has not reached the B output
         register, and that register is empty or BREADY is high.

       E and the first crossing then follow from D as above. Reads never
       delay a write, and AWREADY and WREADY are low while four writes are
       outstanding, which only moves H. For example, with BREADY high, writes
       to MODE whose AW and W come together every other cycle each take effect
       at their own H+3. With BREADY held low, the third of them waits in the
       queue with D at the cycle in which BREADY first rises or later.
   * - CLK_EN written while the units run
     - A new CLK_EN value is in effect from E as above. A unit whose bit is
       clear stops at E.

       Bit 1 clear at a crossing's read-out flags every enabled lane in its
       lane error mask and sends zero energies. With bit 0 clear, calibration
       drops the lane words reaching it (three cycles after they arrive at
       ``lane_data``), so a lane frame with any word dropped is flagged or
       carries energies that are not defined. Bits 0 and 1 are meant to be
       cleared only while the input lanes are idle.

       Bits 2 to 4 change nothing at the ports as long as their unit holds no
       crossing of its mode, that is, when set before the mode write (below)
       or cleared after the drain.
   * - MODE written away from a unit's mode, then its CLK_EN bit cleared
     - With the new mode in effect from E, the encoder and trigger after a
       move out of encoder mode (or the bypass unit after a move out of the
       bypass modes) stay clocked up to E+101 and are gated from E+102. The
       drain is 102 cycles (L + 40). A change between zero suppression and
       top-12 keeps the bypass unit clocked, and a return to the unit's mode
       before E+102 keeps it clocked.

       Software clears the idle unit's CLK_EN bit with a write that takes
       effect at E+102 or later. It is enough to start that write (the later
       of its AW and W handshakes) at least 98 cycles after the B handshake
       of the MODE write, and the testbench waits 12 crossings. Such a write
       then changes nothing at the ports.

       If the CLK_EN write takes effect earlier, at F, the unit stops at F
       instead of E+102. Every frame of the old mode whose last word leaves at
       or after F can then carry payload words, a weight or truncation flag
       and trigger bits left over from an older crossing. ``CNT_HI`` and
       ``CNT_LO`` can miss its counts, and when the encoder stops, the weight
       reads of that crossing and their corrections can be missing too. Frame
       timing, BX, lane error mask, mode, lane count, realign and saturation
       flags stay exact, the CRC matches the words sent, and frames of the new
       mode are not affected. The unit can also hold part of a crossing when
       it is clocked again, so the first crossings of its mode after that are
       not defined either.
   * - MODE written into a unit's mode while its CLK_EN bit is clear
     - Every crossing of that mode read out while the bit is clear gets a
       frame as described above for an early clear. Software sets the bit
       with a write that takes effect no later than the MODE write. Writes to
       the global file take effect in acceptance order, so sending the CLK_EN
       write first is enough.
   * - PED, GAIN or QOFFSET written while lane words or crossings are in
       flight
     - The calibration unit applies a write from a register stage, so its
       registers are in effect from E = D+2 for the cycle D in which the write
       is passed to the calibration file, one cycle later than in every other
       file (E = D+1). With both decoder queues empty, D = H+2 and E = H+4.

       Pedestal and gain are taken per channel word, both in the cycle three
       after the word is on ``lane_data``. A word on ``lane_data`` in cycle A
       uses the new value of its channel when A+3 is E or later, so from
       A = H+1 on with empty queues. The first crossing with the new value is
       the first whose word of that channel arrives at E-3 or later, which
       depends on the lane's own arrival time and not on the schedule. A
       crossing whose lane words arrive around E can have old values in some
       channels and new ones in others, but each word uses one pedestal and
       one gain.

       ``QOFFSET`` is taken once per crossing, at T+8 for phase 9 at T, when
       the exponent is formed from the module sum. A crossing uses the new
       value when T+8 is E or later, so when its phase 9 is at H-4 or later
       with empty queues. The offset from phase 9 is fixed, so a move does not
       change it.
   * - ZS_THR written while crossings are in flight
     - Trigger registers are in effect from E = D+1 (E = H+3 with empty
       queues). A zero-suppression crossing takes ``ZS_THR`` at T+11, when its
       first lane beat reaches the threshold comparators, and compares every
       lane beat of the crossing with that value. It uses the new value when
       T+11 is E or later, so when its phase 9 is at H-8 or later with empty
       queues. A move does not change the offset.
   * - THR_HI, THR_LO or PRESCALE written while crossings are in flight
     - An encoder crossing's score is compared with ``THR_HI`` and
       ``THR_LO`` in one cycle, eleven cycles after the crossing's second
       layer-two issue cycle, and the selection counter steps with
       ``PRESCALE`` in the same cycle. No other cycle of the crossing uses
       these registers. The crossing uses a new value when that cycle is E or
       later.

       Without a move, layer two issues at T+29 and T+30 and the comparison
       is at T+41, so a crossing uses the new value when its phase 9 is at
       H-38 or later with empty queues. In general, let S be phase 0 of the
       first full period after T (S = T+1 without a move). If S is at T+10 or
       earlier, layer two issues at S+28 and S+29 and the comparison is at
       S+40, so each added cycle of a move to a later schedule delays it by
       one (T+50 for nine). If no full period starts from T+1 to T+10, layer
       two runs in the empty beat at T+29 and T+30 and the comparison stays
       at T+41.

       The low trigger bit is set when the score is at or above ``THR_LO``
       and the selection counter is 0. In the comparison cycle the counter
       becomes 0 when the counter plus one is at or above ``PRESCALE``, and
       the counter plus one otherwise. A new ``PRESCALE`` value therefore
       first decides the selection of the encoder crossing after the one that
       takes it.
   * - LOCK_GOOD or LOCK_BAD written while the lanes run
     - They are not taken per crossing. A frame's verdict falls at A+2, with A
       the cycle of its CRC word on ``lane_data`` (see Word lock), and the
       lane compares its run of good or bad frames with the values in effect
       in that cycle, from E = D+1 on. A write with E at A+2
       or earlier therefore decides that frame. The lock state shows in the
       lane error mask and the energies of the crossings read out after that.
   * - A write to the shadow bank and a swap
     - A write passed to the weight store in cycle C-1 or earlier ends in OKAY
       and its word is in the bank before the first crossing on the new bank
       reads it. One passed in C or later ends in SLVERR and changes nothing
       (see Writes at a swap).
   * - A STATUS read and a swap cutoff
     - The read returns the values of its pass cycle, the old roles up to C and
       the new ones from C+1 (see STATUS reads at a swap).
   * - A scrub correction and a slow-control access of the same word
     - They are served in order. The upset is corrected and counted once, and
       the write merges into the corrected word.
   * - A read of the active bank just before a swap or a change to bypass
     - It is answered with the word of the bank it addressed, from the array's
       read or, once the array stops reading that bank, from the scrub path.
   * - Weight accesses during a resync or link-reset
     - Unaffected.
   * - Bank-swap command and a SWAP write in the same period
     - One swap. At a cutoff, a command that arrives up to C is folded into the
       swap at C, while a SWAP write passed in C-1 or later arms the next
       wrap.
   * - Two fast commands in one period
     - Both take effect at the next full period start. A link-reset includes
       what a resync does.
   * - A fast command during a move
     - It waits for the first full period on the new schedule.
   * - A lane frame's CRC word in the first cycle of the period at which a
       resync or link-reset takes effect
     - After a resync the frame is kept. After a link-reset it is judged in
       hunt and never used.
   * - Weight-bank access during the init after reset
     - Accepted and answered when the init ends.

The first crossing that uses a new ``MODE``, ``OUT_LANES`` or ``LANE_EN`` value
depends only on the phase p of H in the full period of crossing c, when the
queues are empty and the schedule runs without a move. The read-out of c-1 is
at H+4-p and that of c at H+14-p.

.. list-table:: First crossing with the new value, queues empty
   :header-rows: 1

   * - Phase of H
     - In effect from
     - Read-out of c-1
     - Read-out of c
     - First crossing
   * - 0
     - H+3
     - H+4
     - H+14
     - c-1
   * - 1
     - H+3
     - H+3
     - H+13
     - c-1
   * - 2
     - H+3
     - H+2
     - H+12
     - c
   * - 3
     - H+3
     - H+1
     - H+11
     - c
   * - 4
     - H+3
     - H
     - H+10
     - c
   * - 5
     - H+3
     - H-1
     - H+9
     - c
   * - 6
     - H+3
     - H-2
     - H+8
     - c
   * - 7
     - H+3
     - H-3
     - H+7
     - c
   * - 8
     - H+3
     - H-4
     - H+6
     - c
   * - 9
     - H+3
     - H-5
     - H+5
     - c

When H falls in an added cycle or a short period, the rule of the first full
period whose phase 9 is at H-2 or later still decides. For example, with H in
the first added cycle after the phase 9 of crossing c at T = H-1, crossing c
takes the new value.

The calibration and trigger registers follow the same way from their
sampling cycles, with queues empty and no move. The first crossing below is
the first whose ``QOFFSET``, ``ZS_THR`` or trigger comparison uses the new
value, for a write whose handshake H falls in phase p of the full period of
crossing c.

.. list-table:: First crossing with a new calibration or trigger value, queues empty
   :header-rows: 1

   * - Phase of H
     - ``QOFFSET`` (T+8, from H+4)
     - ``ZS_THR`` (T+11, from H+3)
     - ``THR_HI``, ``THR_LO``, ``PRESCALE`` (T+41, from H+3)
   * - 0
     - c-1
     - c-1
     - c-4
   * - 1
     - c-1
     - c-1
     - c-4
   * - 2
     - c-1
     - c-1
     - c-4
   * - 3
     - c-1
     - c-1
     - c-4
   * - 4
     - c
     - c-1
     - c-4
   * - 5
     - c
     - c-1
     - c-4
   * - 6
     - c
     - c-1
     - c-4
   * - 7
     - c
     - c-1
     - c-4
   * - 8
     - c
     - c
     - c-3
   * - 9
     - c
     - c
     - c-3

Radiation tolerance
-------------------

Configuration registers and control state are triplicated and voted every
cycle, and a disagreement is repaired in the next cycle and counted in the
unit's upset counter. Weight words carry SECDED. An upset in the datapath
corrupts at most the crossing that holds it.

Datapath upsets
~~~~~~~~~~~~~~~

The datapath flops are the deskew buffer, quantization, the encoder array and
its hidden buffer, requantization, the trigger pipeline, the bypass formats and
the frame assembly in the formatter. An upset in one of them can spoil only
the crossing whose data that flop holds at the time of the upset. That
crossing's header has already arrived, at most four periods before its own
period, and its frame has not yet left completely. Its frame therefore ends at
most L + 74 = 136 cycles after the upset.

For the spoiled crossing, any word of its frame, its trigger port word and its
contribution to ``CNT_HI`` and ``CNT_LO`` may differ. Every other crossing's
frame and trigger word must be as without the upset, and so must the schedule,
the frame timing, every other register and the weights. An upset in a flop that
holds no crossing at that time (for example an empty deskew slot) spoils
nothing.
