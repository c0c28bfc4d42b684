Design review
=============

Each row below is a failing case, worked through with concrete values
against the requirements, with the fix that went into the design and the run
that covers it. Cases DR-1 to DR-10 and R2-1 to R2-6 were worked through
before design work, PG-1 to PG-5 concern the clock-gate tree, and LT-1 to
LT-3 the move of layer two into the next period.
Case SW-1 came from a top-level run that failed on the design's assertions.
In these cases T is phase 9 of the crossing that the case names, and C is the
swap cutoff.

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
     - ``unit.encoder_*`` checks each read enable against the operands,
       including a crossing with one zero half-row. ``top.weights_hidden`` and
       ``top.weights_hidden_64_8`` zero hidden value 3 while hidden value 11
       stays nonzero and compare the frames bit-exact with the model.
   * - DR-2
     - The module-sum read of one crossing and the stream read of the previous
       one hit the same deskew read port in one cycle.
     - High
     - Each lane sums its energies while writing, so the slot is read once, as
       the stream.
     - An assertion in each deskew lane (``sae_deskew_lane``) allows one read
       of each energy register file per crossing, so never two in one cycle,
       checked in ``unit.front`` and all top-level runs. ``top.saturate`` runs
       it at full occupancy, and ``top.lane_slots`` with every lane at each
       distance from the read point.
   * - DR-3
     - A read of the active bank waits for the array's next read of its word,
       but a swap or bypass mode means that read never comes, and the read
       queue hangs.
     - High
     - Captures are taken only from the requested bank and move to the
       maintenance pipeline when that bank stops being read.
     - ``unit.weights`` reads the active bank just before a swap and before the
       array is gated, with a cycle watchdog. ``top.weights_read_swap``,
       ``top.weights_read_swap_wrap`` and ``top.weights_read_bypass`` send
       bursts of active-bank reads across the cutoff and a change to a bypass
       mode, checked against the model and the AXI watchdog.
   * - DR-4
     - A slow active-bank read followed by a fast shadow-bank read comes back
       in the wrong order, and the decoder swaps their data.
     - High
     - Every child answers each direction in acceptance order.
     - ``unit.weights`` and ``top.weights_mixed`` mix active and shadow
       accesses with back-pressure. ``top.weights_slices`` puts shadow-bank
       and other children's reads between captured reads of the active bank,
       with four reads in flight. The decoder checker (``a_r_order``,
       ``a_b_order``) ties each response to its request in all top-level runs.
   * - DR-5
     - In bypass modes nothing is scrubbed, and a weight word can collect two
       upsets before encoder mode resumes.
     - High
     - The scrubber runs in every mode and covers both banks in bypass, with a
       pass well under 100 crossings.
     - ``unit.weights`` scrubs forced upsets in encoder and bypass modes and
       checks the counts. ``top.upset`` and ``top.upset_full`` flip weights in
       both banks while the mode changes and reconcile them with ``CORR0`` and
       ``CORR1``.
   * - DR-6
     - A flip in the merge register of a read-modify-write, or in a crossing's
       bank tag, writes a valid wrong word or reads the wrong bank.
     - High
     - Registers on the weight write path hold codewords or triplicated data,
       and the bank of each read comes from triplicated swap state.
     - ``top.upset_merge`` flips maintenance-pipeline copies just after
       shadow-bank writes and reads both banks back. ``top.upset_bank_tag``
       flips the array port's tags, the swap registers and the issue tag under
       traffic and across a swap.
   * - DR-7
     - With a latent of eight, one layer-two cycle carries only hidden values 0
       to 15.
     - High
     - Layer two always takes two cycles, and unused columns are gated.
     - ``unit.encoder_48_12``, ``unit.encoder_32_8``, ``top.bitexact_64_12``
       and ``top.bitexact_64_8`` compare the smaller latents bit-exact with the
       model.
   * - DR-8
     - With the phase fixed at reset release, the latency from the real last
       input word reaches 113 cycles.
     - High
     - Alignment places phase 9 on the latest lane's CRC word and stays fixed
       through a slip and relock.
     - Every top-level run with traffic checks the latency of each crossing
       outside realignments, among them ``top.lanes_spread`` with lanes
       spread over the window and
       ``top.reset_mid`` with a reset in mid-traffic. ``unit.link`` checks
       slips and relock.
   * - DR-9
     - Row-level read skipping and ungated register groups keep power near the
       full-occupancy figure at 5% occupancy.
     - High
     - Weight words are sliced per operand, and large register groups are
       gated by activity.
     - ``make power`` measures the 5% window against full occupancy and checks
       the ratio against its target. ``make activity`` shows on the RTL which
       units follow their work.
   * - DR-10
     - Merging eight sorted channels into a running top 12 in one cycle needs
       about 5 ns.
     - High
     - A pipelined sort per group of eight and a pipelined merge tree, with no
       feedback loop.
     - ``unit.output_*`` checks the top-12 list against a model, with ties and
       equal energies. ``make synth`` times the bypass unit within the block,
       and ``make pnr`` times the ``sort8`` and ``top_merge`` layouts.
   * - R2-1
     - One upset in the single reset synchronizer clears all three copies of
       every triplicated register and erases both banks.
     - High
     - Three reset synchronizers, each resetting one copy, and the rest of the
       block reset from their majority.
     - ``top.upset_reset_sync`` drops each stage of each synchronizer under
       traffic and checks the frames and both banks. ``top.upset`` and
       ``top.upset_full`` also flip the synchronizers.
   * - R2-2
     - An upset in a word's clock-gate latch clocks it with another word's
       codeword, which no check can see.
     - High
     - The clock gate holds its enable in three latches voted ahead of the AND.
     - ``top.upset_word_gate`` flips one latch of a weight word's gate, also
       during shadow-bank loads, and reads both banks back. ``top.upset`` and
       ``top.upset_full`` flip latches drawn at random from all gates (about
       200 flips over five classes of state in ``top.upset_full``).
   * - R2-3
     - A resync that moves the read point earlier can only stretch periods, so
       it either loses a frame or breaks the latency.
     - High
     - Crossings that no longer fit after a move to an earlier schedule get
       two-cycle short periods and two-cycle short frames marked by mode 3, so
       no crossing is skipped and the full crossings keep the latency. Deskew
       slots follow a counter that advances with every period, short ones
       included.
     - ``top.moves_*`` in 64/16, 48/12 and 32/8 move the schedule earlier and
       back in every mode and output lane count, against the model.
       ``unit.control`` checks the short periods of earlier moves cycle by
       cycle.
   * - R2-4
     - An upset in the score drops a low-threshold pass, and a pass-counting
       prescaler then fires one pass late for ever.
     - Medium
     - The prescaler selects crossings by a triplicated crossing counter that
       does not depend on the data.
     - ``unit.control`` runs the prescaler with passing and failing scores.
       ``top.thresholds`` checks the thresholds and prescaler values against
       the model.
   * - R2-5
     - A write in flight to the shadow bank lands in the new active bank when a
       swap is armed at the last moment, and a realignment to BX 0 counts as a
       swap boundary.
     - High
     - The timing unit decides the swap at a fixed cutoff, only at a natural
       wrap, and no maintenance operation is issued after the cutoff.
     - ``unit.weights`` passes shadow writes just before and in the cutoff
       cycle, and ``unit.control`` checks that an orbit-zero or a move gives no
       swap. ``top.swap_race`` sends shadow-bank writes across the cutoff
       against the model.
   * - R2-6
     - A half write to an uncorrectable word re-encodes its wrong bits as a
       valid word.
     - High
     - Full halves are staged until the other half arrives, and partial writes
       to such a word end in SLVERR.
     - ``unit.weights`` and ``top.sc_uncorrectable`` check SLVERR on partial
       writes and the staged two-half repair of an uncorrectable word. The
       top-level run flips two stored bits by hierarchical reference and also
       checks the raw read data.
   * - PG-1
     - A lone hit in layer-one cycle 0 loads its product, cycles 1 to 7 are
       all zero so the array's tree gate stays shut, and layer two then opens
       the gate and carries the old product into a layer-two sum.
     - High
     - The tree gate opens on the OR of the activity flags that travel with
       every tree stage, plus an accumulator clear or hand-over.
     - ``a_product_lands`` in ``sae_encoder`` requires a nonzero product to
       reach the sum stage two enabled cycles later. ``top.sparse`` and
       ``top.sparse_32_8`` put a lone channel in the first layer-one cycle and
       compare the frames bit-exact with the model.
   * - PG-2
     - In encoder mode the bypass unit's gate is shut for hours. A flipped
       threshold copy never gets an edge, and a second flip later gives a
       wrong vote.
     - High
     - Every copy mismatch below a gate is ORed into that gate's enable, and
       the gate stays open one more cycle after it.
     - ``top.upset_idle_config`` and ``top.upset_idle_units`` flip register
       copies while their unit is idle, configuration registers twice in two
       different copies, and check that each flip is repaired and counted
       once. ``unit.front`` refreshes a calibration copy with the unit clock
       shut.
   * - PG-3
     - The scrub-interval counter sits under the weight store's gate, which
       stays shut in bypass because no scrub is due, so no scrub becomes due.
     - High
     - Scrubs are paced by a counter on the free clock whose request opens
       the store's gate.
     - ``top.upset_scrub_bypass`` flips weights in both banks during zero
       suppression and top-12 and checks that the scrubber corrects and counts
       each one.
   * - PG-4
     - On return from bypass to encoder mode the scrubber works on an
       active-bank word with a flip when the array first reads it, both write
       it back and the flip is counted twice.
     - Medium
     - Maintenance stops issuing on the active bank in the cycle the encoder
       clock enable rises, before any encoder read, and an operation in flight
       on that bank is dropped at its last stage.
     - ``a_maint_not_on_array_bank`` in the weight store runs in
       ``unit.weights`` and all top-level runs. ``top.upset_mode_return`` flips
       active-bank words under scrub across returns to encoder mode and checks
       the frames against the model and the correction counter against the
       flips.
   * - PG-5
     - The tree alone saves only the gates' own latch power, about 2 to 3 mW
       in both windows, and the 5% window stays near 61% of full.
     - High
     - Hold wide write buses and read addresses still outside their cycles,
       cut the weight store's floor in every mode, and measure occupancy as
       the array sees it.
     - ``make power`` reports power per unit and instance with the clock-pin
       share and the occupancy of each window. ``make activity`` counts the
       work and gate activity of each unit on the RTL.
   * - SW-1
     - Nine added cycles follow a swap cutoff. The last reads of the old
       crossings move to about C+54, and the fixed release at C+59 falls
       inside the six-cycle guard before it.
     - High
     - The old bank is released at a fixed count of cycles after the cutoff
       that belong to a full period (D, 43 cycles), so added cycles and short
       periods both hold it, with one rule for every mode and encoder clock
       state. Each read class takes only the crossings before the swap that
       can still start reading it after swap_go as old (one or two, see
       LT-3).
     - ``top.swap_move``, ``top.swap_window``, ``top.swap_window_mode`` and
       ``top.swap_window_clock``, each also in 32/8, put added cycles, short
       periods, resyncs and encoder clock changes between the cutoff and the
       release, with old-bank writes passed in D and D+1. Assertions in
       ``sae_weight_swap`` check the release count and the bank of each first
       read.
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
     - An encoder assertion, checked in ``unit.encoder_*`` and all top-level
       runs, requires layer two of each crossing to issue in the next full
       period or on the empty beat and to read only that crossing's hidden
       values. ``make synth`` times the new stages, and the ``top.bitexact*``
       and ``unit.encoder_*`` runs compare the results bit-exact with the
       model.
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
     - ``top.moves_1``, ``top.moves_10``, ``top.moves_25`` and
       ``top.moves_49``, each also in 48/12 and 32/8, move the schedule earlier
       by those distances and then back, as ``top.moves_9`` does by nine
       cycles. The frames and the trigger port are compared with the model.
   * - LT-3
     - With the bias reads moved ahead and the drain count and windows left as
       they were, crossing swap_seq+4 can read layer-two biases at C+65 while a
       nine-cycle move puts the release at C+68, so it reads the old bank.
     - High
     - The windows and D are derived again from the new read times: one old
       crossing for layer-one weights and biases, two for layer-two weights
       and biases, and D = 43.
     - ``top.swap_window``, also in 32/8, starts nine added cycles in each
       period of the drain. ``top.swap_window_mode`` and
       ``top.swap_window_clock`` change the encoder mode or the clock between
       the cutoff and the release instead. Assertions in ``sae_weight_swap``
       check the bank of each first read against its crossing.
