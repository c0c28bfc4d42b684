Sigtuna-AE architecture
=======================

Sigtuna-AE is a statically scheduled pipeline on one 400 MHz clock. A bunch
crossing lasts ten cycles, and the timing unit cuts time into periods of ten
cycles, one per crossing. Nothing in the datapath waits for anything: every
unit handles a crossing in a fixed number of cycles, so the latency is a
property of the schedule and never of the data. Only slow control uses
handshakes.

We triplicate control state and configuration and protect weights with SECDED.
The datapath is a single copy, and nothing in it lives longer than the crossing
it belongs to, so an upset there can spoil one crossing and never the next.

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
then lets the current period finish and starts the next one late enough that
the new phase 9 matches. A move therefore only ever stretches a period.

Everything after the deskew buffer runs off the stream of beats that the deskew
read produces. The deskew unit reads a crossing a few cycles after phase 9 and
sends its lanes one per cycle, the quantizer turns them into eight activations
per cycle, and each later unit starts on the first beat it sees. The formatter
is the one place where the schedule comes back in: it sends each frame a fixed
76 cycles after phase 9, taking the crossing's records from small buffers
indexed by the crossing's sequence number. The records normally arrive about
fifteen cycles before they are needed, which covers the nine cycles by which a
stretched period can delay the encoder's layer two.

Input link and deskew
---------------------

Each lane unit hunts for the header position one candidate at a time, with a
running CRC, and locks after a few good frames in a row. Once locked, a lane
decides at the header whether the frame is within four crossings of its read
and which deskew slot it belongs to: the slot is the current period's sequence
number plus the distance in crossings. Energies are calibrated on arrival, one
channel per lane per cycle, and written into the slot as they come. The CRC
word decides whether the slot is committed. A bad frame simply never commits,
and the read finds the slot without the expected BX and flags the lane.

Each lane also sums its eight calibrated energies while writing, and the sum is
kept beside the slot. The read therefore needs only the partial sums to form
the module sum and the exponent, and reads each energy register file exactly
once, as the stream into the quantizer.

Encoder array
-------------

The array has eight rows and 32 columns. In layer one each input lane of eight
channels takes one cycle: row r carries channel 8k + r in cycle k to every
column, and column j accumulates output j. In layer two each row carries two
hidden values, one for columns 0 to 15 and one for columns 16 to 31, and the
two halves are added at the end. A period holds layer one of the newest
crossing followed by layer two of the crossing two periods older, because the
hidden values of the previous crossing are not requantized in time for the
next slot.

A zero operand gates itself: it holds its operand register, its products reach
the adder trees as zeros, and its weight words are not read. At low occupancy
the array and the weight banks therefore do very little.

Weight store
------------

Weights live in 40 slices per bank, each a small register file of 72-bit Hsiao
words. A weight word holds the eight weights that one operand meets in eight
adjacent columns, so each operand reads exactly its own words. Every read is
corrected on the way to the array, and a corrected word is written back. The
bank that each kind of read uses (layer-one weights, layer-two weights, and the
two kinds of bias reads) comes from triplicated swap state, so a swap at the
orbit wrap moves each kind over exactly when the first crossing on the new bank
reaches it.

Slow control and the scrubber share one in-order maintenance pipeline on the
shadow bank. Reads of the active bank in encoder mode borrow the array's own
corrected read of the word, forcing it if the operand would skip it.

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
word's data and leave a valid codeword behind.
