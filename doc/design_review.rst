Design review
=============

Each row below is a failing case, worked through with concrete values
against the requirements, with the fix that went into the design and the run
that covers it. Cases DR-1 to DR-10 and R2-1 to R2-6 were worked through
before design work, PG-1 to PG-5 concern the clock-gate tree, and LT-1 to
LT-3 the move of layer two into the next period.
Case SW-1 came from a top-level run that failed on the design's own
assertions. In these cases T is phase 9 of the crossing that the case names,
and C is the swap cutoff.

Every simulation run named in the last column passes in ``make test-full``
on cdfb5c3 and, except ``top.upset_full``, in ``make test`` on 7c42b8c.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - In layer two, hidden value 3 is zero and hidden value 11 is 57. Gating a
       whole row drops the product with 57 from every latent output.
     - High
     - Gating follows the operand: each half-row in layer two has its own
       operand and its own weight words.
     - ``unit.encoder_*``: every read enable checked against the operands, with a crossing that has exactly one zero half-row. ``top.weights_hidden`` and ``top.weights_hidden_64_8``: hidden value 3 zero in about half the crossings while hidden value 11 stays at 57, with dense and sparse hidden values, bit-exact against the model. Top-level bit-exact runs.
   * - DR-2
     - The module-sum read of one crossing and the stream read of the previous
       one hit the same deskew read port in one cycle.
     - High
     - Each lane sums its energies while writing, so the slot is read once, as
       the stream.
     - Assertion in ``sae_deskew`` that each energy register file sees at most one read per cycle, run in ``unit.front`` and every top-level run. ``top.saturate`` (full occupancy).
   * - DR-3
     - A read of the active bank waits for the array's next read of its word,
       but a swap or bypass mode means that read never comes, and the read
       queue hangs.
     - High
     - Captures are taken only from the requested bank and move to the
       maintenance pipeline when that bank stops being read.
     - ``unit.weights``: active-bank reads just before a swap and just before the array is gated, with a cycle watchdog. ``top.weights_read_swap_wrap`` and ``top.weights_read_bypass``: bursts of active-bank reads up to the swap cutoff and across a change to a bypass mode, against the model, with the AXI watchdog. ``top.weights_read_swap`` runs the same reads with a schedule move before each swap.
   * - DR-4
     - A slow active-bank read followed by a fast shadow-bank read comes back
       in the wrong order, and the decoder swaps their data.
     - High
     - Every child answers each direction in acceptance order.
     - ``unit.weights``: random active and shadow accesses with back-pressure. ``top.weights_mixed`` against the model. The decoder checker (``a_r_order``, ``a_b_order``) ties every response to its own request in every top-level run.
   * - DR-5
     - In bypass modes nothing is scrubbed, and a weight word can collect two
       upsets before encoder mode resumes.
     - High
     - The scrubber runs in every mode and covers both banks in bypass, with a
       pass well under 100 crossings.
     - ``unit.weights``: forced upsets scrubbed in encoder and bypass modes, counted exactly. ``top.upset`` and ``top.upset_full``: weight flips into both banks while the mode changes among all three, each reconciled with ``CORR0`` and ``CORR1``.
   * - DR-6
     - A flip in the merge register of a read-modify-write, or in a crossing's
       bank tag, writes a valid wrong word or reads the wrong bank.
     - High
     - Registers on the weight write path hold codewords or triplicated data,
       and the bank of each read comes from triplicated swap state.
     - ``top.upset_merge``: a copy of a maintenance-pipeline register flipped one to eight cycles after each of 300 shadow-bank writes, then both banks read back. ``top.upset_bank_tag``: every bit of every copy of the array port's tags, the swap registers and the issue tag flipped under traffic and across a swap.
   * - DR-7
     - With a latent of eight, one layer-two cycle carries only hidden values 0
       to 15.
     - High
     - Layer two always takes two cycles, and unused columns are gated.
     - ``unit.encoder_48_12`` and ``unit.encoder_32_8``, ``top.bitexact_64_12`` and ``top.bitexact_64_8``.
   * - DR-8
     - With the phase fixed at reset release, the latency from the real last
       input word reaches 113 cycles.
     - High
     - Alignment places phase 9 on the latest lane's CRC word and stays fixed
       through a slip and relock.
     - Latency checked on every crossing in every top-level run, with lanes spread over the window (``top.lanes_spread``), reset in mid-traffic (``top.reset_mid``) and slips (``unit.link``).
   * - DR-9
     - Row-level read skipping and ungated register groups keep power near the
       full-occupancy figure at 5% occupancy.
     - High
     - Weight words are sliced per operand, and large register groups are
       gated by activity.
     - ``make power`` on the netlist of 19fc361: 44.4% of full occupancy
       at 5% occupancy (22.87 mW against 51.56 mW), which meets the target of
       at most 45%. The clock is ideal, and clock-tree power that is the same
       in both windows can use up the margin of 0.6 points.
   * - DR-10
     - Merging eight sorted channels into a running top 12 in one cycle needs
       about 5 ns.
     - High
     - A pipelined sort per group of eight and a pipelined merge tree, with no
       feedback loop.
     - ``unit.output_*``: top-12 against a model, with ties and equal
       energies. ``make synth`` on 6262199 times the whole block, the bypass
       unit included, with a worst setup slack of +721.2 ps to flops at WC on
       an ideal clock and without wires. ``make pnr`` of ``sort8`` on 0f5298b
       keeps +231.9 ps at WC and of ``top_merge`` on cdfb5c3 +110.0 ps,
       with the budget table of the 6262199 netlist.
   * - R2-1
     - One upset in the single reset synchronizer clears all three copies of
       every triplicated register and erases both banks.
     - High
     - Three reset synchronizers, each resetting one copy, and the rest of the
       block reset from their majority.
     - ``top.upset_reset_sync``: each stage of each of the three synchronizers dropped to 0 under traffic, frames and both banks checked. Reset flips also run in ``top.upset`` and ``top.upset_full``.
   * - R2-2
     - An upset in a word's clock-gate latch clocks it with another word's
       codeword, which no check can see.
     - High
     - The clock gate holds its enable in three latches voted ahead of the AND.
     - ``top.upset_word_gate``: 400 flips of one latch of a weight word's gate, half during a shadow-bank load, then both banks read back. ``top.upset`` and ``top.upset_full`` flip latches of every gate.
   * - R2-3
     - A resync that moves the read point earlier can only stretch periods, so
       it either loses a frame or breaks the latency.
     - High
     - Crossings that no longer fit after a move to an earlier schedule get
       two-cycle short periods and two-cycle short frames marked by mode 3, so
       no crossing is skipped and the full crossings keep the latency. Deskew
       slots follow a counter that advances with every period, short ones
       included.
     - ``top.moves_1``, ``top.moves_9``, ``top.moves_10``, ``top.moves_25``,
       ``top.moves_39`` and ``top.moves_49`` in 64/16, 48/12 and 32/8 against
       the model: moves
       earlier by those distances and back, in every mode and output lane
       count. ``unit.control``: the short periods of moves earlier by 1 to 9,
       10, 25, 39, 40, 49 and 50 cycles, cycle by cycle.
   * - R2-4
     - An upset in the score drops a low-threshold pass, and a pass-counting
       prescaler then fires one pass late for ever.
     - Medium
     - The prescaler selects crossings by a triplicated crossing counter that
       does not depend on the data.
     - ``unit.control``: prescaler values 0, 1, 2 and 7 with passing and failing scores. ``top.thresholds``.
   * - R2-5
     - A write in flight to the shadow bank lands in the new active bank when a
       swap is armed at the last moment, and a realignment to BX 0 counts as a
       swap boundary.
     - High
     - The timing unit decides the swap at a fixed cutoff, only at a natural
       wrap, and no maintenance operation is issued after the cutoff.
     - ``unit.weights``: a shadow write one cycle before the cutoff and one in the cutoff cycle. ``unit.control``: no swap at an orbit-zero or move. ``top.swap_race``.
   * - R2-6
     - A half write to an uncorrectable word re-encodes its wrong bits as a
       valid word.
     - High
     - Full halves are staged until the other half arrives, and partial writes
       to such a word end in SLVERR.
     - ``unit.weights``: partial-strobe SLVERR and the staged two-half repair of an uncorrectable word.
   * - PG-1
     - A lone hit in layer-one cycle 0 loads its product, cycles 1 to 7 are
       all zero so the array's tree gate stays shut, and layer two then opens
       the gate and carries the old product into a layer-two sum.
     - High
     - The tree gate opens on the OR of the activity flags that travel with
       every tree stage, plus an accumulator clear or hand-over.
     - ``a_product_lands`` in ``sae_encoder``: a nonzero product reaches the sum stage two enabled cycles later. ``top.sparse`` and ``top.sparse_32_8``: 5% of channels with a nonzero activation and a lone channel in the first layer-one cycle, bit-exact against the model.
   * - PG-2
     - In encoder mode the bypass unit's gate is shut for hours. A flipped
       threshold copy never gets an edge, and a second flip later gives a
       wrong vote.
     - High
     - Every copy mismatch below a gate is ORed into that gate's enable, and
       the gate stays open one more cycle after it.
     - ``top.upset_idle_config``: one copy of each unit's configuration flipped while the unit is idle, the copy repaired and counted exactly, then a second copy flipped. ``top.upset_idle_units``: configuration and control copies of every unit flipped while that unit is idle, including the bypass, trigger, timing unit and clock controller, each repaired and counted once. ``unit.front``: a calibration copy refreshed with the unit clock shut. The formatter has no unit gate (it works in every cycle).
   * - PG-3
     - The scrub-interval counter sits under the weight store's gate, which
       stays shut in bypass because no scrub is due, so no scrub becomes due.
     - High
     - Scrubs are paced by a counter on the free clock whose request opens
       the store's gate.
     - ``top.upset_scrub_bypass``: 32 weight flips in both banks over about 600 crossings of zero suppression and top-12, every one corrected and counted.
   * - PG-4
     - On return from bypass to encoder mode the scrubber works on an
       active-bank word with a flip when the array first reads it, both write
       it back and the flip is counted twice.
     - Medium
     - Maintenance stops issuing on the active bank in the cycle the encoder
       clock enable rises, before any encoder read, and an operation in flight
       on that bank is dropped at its last stage.
     - ``a_maint_not_on_array_bank`` in the weight store, checked in ``unit.weights`` and every top-level run. ``top.upset_mode_return``: flipped active-bank words under scrub across returns to encoder mode, frames against the model and the correction counter exact.
   * - PG-5
     - The tree alone saves only the gates' own latch power, about 2 to 3 mW
       in both windows, and the 5% window stays near 61% of full.
     - High
     - Hold wide write buses and read addresses still outside their cycles,
       cut the weight store's floor in every mode, and measure occupancy as
       the array sees it.
     - ``make power`` reports power per unit and instance with the clock-pin share, and the fraction of channels with a nonzero activation in each window. On the netlist of 19fc361 the 5% window has 3.2 of 64 channels nonzero and draws 44.4% of full occupancy (ideal clock). On the older netlist of db05a1e it drew 44.5%, with the encoder at 0.37 and the weight store at 0.33 of their full power.
   * - SW-1
     - Nine added cycles follow a swap cutoff. The last reads of the old
       crossings move to about C+54, and the fixed release at C+59 falls
       inside the six-cycle guard before it.
     - High
     - The old bank is released at a fixed count of cycles after the cutoff
       that belong to a full period (D, now 43), so added cycles and short
       periods both hold it, with one rule for every mode and encoder clock
       state. Each read class takes only the crossings before the swap that
       can still start reading it after swap_go as old (one or two, see
       LT-3).
     - ``top.swap_move``: moves with one to nine added cycles after the first
       period on the new bank. ``top.swap_window``: nine added cycles after
       each period in the window, earlier moves with short periods and two
       resyncs in a row. ``top.swap_window_mode`` and
       ``top.swap_window_clock``: MODE and ``CLK_EN`` writes that start or
       stop the encoder clock in C+1 to C+16. Each also in 32/8, with
       old-bank writes passed in D and D+1. Assertions in ``sae_weight_swap``
       check the release count and the bank of every first read against its
       crossing.
   * - LT-1
     - Final layer-one sums of crossing N are ready at T+23, and layer two of
       N issues at T+29. With two cycles of waiting for the bias word, six
       requantization stages and eight lanes, hidden values 8 to 15 arrive one
       cycle late and 24 to 31 two cycles late. Sixteen lanes alone cannot be
       fed, because outputs l and 8+l share one single-port bias slice.
     - High
     - Bias words are read ahead and held per crossing, and requantization has
       four stages of sixteen lanes and takes hidden values 0 to 15 first, so
       they are ready at T+27 and 16 to 31 at T+28.
     - The encoder assertion that layer two of each crossing issues in the next full period or on the empty beat and reads only its own crossing's hidden values, checked in ``unit.encoder_*`` and every top-level run. ``make synth`` on 6262199, which fails on negative setup slack, on the new stages. ``top.bitexact``, ``top.bitexact_48_12``, ``top.bitexact_32_8``, ``top.bitexact_64_12``, ``top.bitexact_64_8`` and ``unit.encoder_64_16``, ``unit.encoder_48_12`` and ``unit.encoder_32_8``, bit-exact against the model.
   * - LT-2
     - A resync moves the schedule 49 cycles earlier after the full period of
       crossing P. Short periods and added cycles fill T+1 to T+21, and the
       next full period starts at T+22, so
       layer two of P would run at T+50 and its score would be ready only
       about when P's last frame word leaves, L = 62 cycles after T.
     - High
     - The deskew unit sends one empty beat on the ten-cycle grid, on which
       the pending layer two runs at T+29 and T+30, and the layer-two slot of
       the next full period stays idle.
     - ``top.moves_1``, ``top.moves_10``, ``top.moves_25`` and ``top.moves_49``, each also in 48/12 and 32/8: moves earlier by those distances, and the later moves of ``top.moves_1`` and ``top.moves_9``, with the frames and the trigger port compared with the model.
   * - LT-3
     - With the bias reads moved ahead and the drain count and windows left as
       they were, crossing swap_seq+4 can read layer-two biases at C+65 while a
       nine-cycle move puts the release at C+68, so it reads the old bank.
     - High
     - The windows and D are derived again from the new read times: one old
       crossing for layer-one weights and biases, two for layer-two weights
       and biases, and D = 43.
     - ``top.swap_window``, ``top.swap_window_mode`` and ``top.swap_window_clock``, each also in 32/8 (``_32_8``): nine added cycles starting in each period of the drain. The assertions in ``sae_weight_swap`` that check the bank of every first read against its crossing.
