Localized-statistics post-processor: microarchitecture
======================================================

The post-processor is a store-and-forward stage behind the decoder. Every correction is stored
whole in a queue while it arrives, classified when its status beat comes in, and sent on in
arrival order. Most corrections only pass through. An unconverged one becomes a job for a single
engine, which computes the checks the decoder's answer leaves unsatisfied, grows clusters around
them in sweeps and solves the clusters by GF(2) elimination, all in flops with a few rotators.
The engine runs one job at a time, and every step of a job takes a fixed number of cycles, so the
reference model predicts the cycle of every output beat.

This page is for a new colleague. What the ports and registers do, the bit-exact job and the
timing rules are in the post-processor's interface specification, and we do not repeat them.

Units
-----

.. code-block:: text

   s_axil ──► cbp_lsd_csr ◄─────────────── event pulses, status
                  │ settings
   s_cfg ───► cbp_lsd_loader ──► cbp_lsd_tables ── geometry, column lists, priors ──┐
                  ▲ hold-off                                                       │
   s_syn ───► cbp_lsd_syn_tap ──► m_syn                                            │
                  │ syndrome queue, lookup                                         ▼
   s_cor ───► cbp_lsd_intake ── job ──► cbp_lsd_residual ─► cbp_lsd_grow ◄─► cbp_lsd_elim
   s_post ──►     │ (queues,                                   │ result
                  │  buffers)   dispatch                       ▼
                  └──────────────────────────────────────► cbp_lsd_egress ──► m_cor

.. list-table::
   :header-rows: 1
   :widths: 16 20 40 24

   * - unit
     - module
     - job
     - state
   * - registers
     - ``cbp_lsd_csr``
     - AXI4-Lite slave, settings, counters, error flags, interrupt
     - registers and counters
   * - loader
     - ``cbp_lsd_loader``
     - takes an image, checks it and its CRC, writes the slot's geometry, lists and priors
     - check flags, CRC
   * - code tables
     - ``cbp_lsd_tables``
     - two banks of two slots, slot codes, the engine's slot view
     - geometry and column lists in flops, priors in RAM
   * - syndrome tap
     - ``cbp_lsd_syn_tap``
     - forwards syndromes through a two-beat slice, keeps a checked copy of each packet, looks
       sequence numbers up
     - syndrome queue
   * - intake
     - ``cbp_lsd_intake``
     - frames corrections and exports, classifies, dispatches in queue order, owns the
       deadlines and the load hold-off
     - correction queue, export buffers
   * - residual
     - ``cbp_lsd_residual``
     - computes ``s' = s ⊕ He`` and hands the seeds to growth
     - one 768-bit accumulator
   * - cluster growth
     - ``cbp_lsd_grow``
     - step sequencer, sweeps, joins, merges, the finish step
     - check store, joined-qubit map, roots
   * - elimination
     - ``cbp_lsd_elim``
     - inserts joined columns into a fully reduced basis, reports unsolved clusters
     - basis, local rows, residual
   * - egress
     - ``cbp_lsd_egress``
     - sends each entry in order, patched if solved, with its outcome
     - dispatched entries, patch mask

Units are joined by the ``cbp_lsd_*_if`` interfaces, and ``cbp_lsd_pkg`` holds every width,
capacity, code and step length. Cluster growth is split into a walk, a join engine, a check store
and a finish submodule. The intake has one framer for each input stream. The RAMs go through the
project's 1R1W wrapper.

Life of a correction
--------------------

The tap forwards a syndrome to the decoder and writes its 12 rows into a free entry of the
syndrome queue, with the sequence number and the copy checks in flops. When the correction comes
back, the intake writes its beats into the tail entry of the correction queue as they arrive.

The correction's sequence number is fixed from the cycle after its first beat, so the tap
compares it with all 48 entries a cycle ahead and registers the result. An entry opened in that
cycle takes its compare from the incoming beat's ``tuser`` instead of its stored number, because
a one-beat packet is already closed in the next cycle. In the cycle ``a`` of the
status beat only the pick is left, which takes the oldest hit among the closed, unmatched
entries. The intake classifies the entry in that same cycle, captures the settings and the slot
state, and releases the export buffers of a correction that is not a job. That is why the pick
cannot wait a cycle. The pick and the classification fill cycle ``a``, so the bound index and the
number of entries to drop are registered and used from ``a + 1``, and ``CNT_SYN_DROPPED`` moves a
cycle late. An entry whose ``tlast`` comes in cycle ``a`` is not closed yet and takes no part.
The classified entry waits one cycle and can be dispatched from ``a + 2``.

The release of export buffers in cycle ``a`` is dropped when a queued entry classified as a job
carries the same number. That is one compare of the correction's number, a flop, with the 51
entries' numbers, also flops, so it runs beside the pick and not behind it. The intake also
keeps which buffer the engine reads, and a job passed through at its deadline skips that buffer,
so only the running job's own end frees it.

Dispatch walks the queue in order. A pass-through entry goes straight into the egress's FIFO.
A job also needs an idle engine and its export (or a reason not to wait for one), and it goes to
the engine and into the egress FIFO at the same time, marked as waiting for a result. The egress
reads the beats from its own copy of the correction queue one cycle ahead of the output, and a
64-bit keep mask and flip word in flops apply the patch and the status rewrite of a solved job
on the way out.

The intake's deadline counter for the head job runs from the status beat. In cycle ``D`` it
pulses ``deadline`` into the engine, which presents DEADLINE at once unless its own result is
due in that cycle. A job that is still waiting in cycle ``D`` never reaches the engine.

The engine
----------

Residual. The residual unit reads the 24 column words of the correction and the 12 syndrome rows
in parallel from the handshake cycle on. Each column word goes through up to six rotators, one per
block of the column, and the rotated words are XORed into their block rows. The blocks of one
column lie in distinct rows, so every row takes at most one word per cycle. A priority scan then
hands the set bits of the accumulator to growth as seeds, one per cycle, and stops at the 33rd.

Walk. A sweep starts by reading the check store one block row per cycle and keeping the checks
whose cluster is unsolved, which is the snapshot. It then walks the block columns, one per cycle.
Six rotators turn the snapshot rows of the column's blocks into marks on its lanes, and the levels
of the column are formed from the export buffer word (or the priors) read in the same cycle.
Candidates at or below the threshold go into a four-column queue, and the walk keeps the least
level of the candidates it has seen for the end of the sweep. The walk pauses while the queue is
full. The pause is paid for by the joins that fill the queue, each of which is charged its own
8 cycles.

Join engine. Every join takes a fixed slot of 8 cycles. It picks the lowest pending lane at the
head of the queue, computes the qubit's checks from the column list, reads them from the check
store (banked by block row, so all six come in one cycle), gives new local rows to the checks in
no cluster, merges every touched cluster into the least root, and writes the store back. The
roots table has 32 entries and is rewritten on every merge, so a lookup never chains. The column
over the local rows then goes to the elimination.

Elimination. The basis lives in flops as 64 pivot words of 128 row bits plus 64 combination bits.
Because it is fully reduced, the raw bit of the new column at each pivot row decides whether that
pivot takes part, so the reduction is a single masked XOR of up to 64 words, split over two
cycles. A lowest-set-row finder picks the new pivot row, and one update cycle stores the pivot and
clears that row from every other pivot and from the residual. The unit keeps one residual flag per
label and folds them through the roots table into the unsolved mask that the walk uses for its
next snapshot. A join is answered within 6 cycles, inside the 8-cycle slot.

Finish. At the end of the job the finish step walks the block columns once. For every column it
builds the patch word from the pivots in the solution and adds up the priors of the patched
correction, which gives the patch vector and the new WEIGHT.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - store
     - unit
     - size and kind
   * - correction queue
     - intake
     - 51 × 25 words of 64 bits, two 1R1W RAM copies written together (egress and engine read
       one each), sequence numbers and banks in flops
   * - syndrome queue
     - syndrome tap
     - 48 × 12 words of 64 bits in RAM, sequence numbers, copy checks and match flags in flops
   * - export buffers
     - intake
     - 2 × 24 words of 576 bits in RAM, gathered from 9 beats per column
   * - priors
     - code tables
     - 4 slots × 24 words of 512 bits in one RAM
   * - geometry and column lists
     - code tables
     - 4 slots × 1,584 bits of column lists (24 columns × 6 blocks × 11 bits) in flops
   * - check store
     - cluster growth
     - 768 × (member, label, local row), 9,984 bits in flops, 12 banks by block row
   * - joined-qubit map
     - cluster growth
     - 1,536 bits in flops
   * - basis
     - elimination
     - 64 × (128 + 64) bits, 12,288 bits in flops
   * - local rows and residual
     - elimination
     - 128 × (label, residual bit) in flops
   * - patch
     - egress
     - one keep mask and flip word of 64 bits, loaded per column from the result

Everything above 4,096 bits goes behind the RAM wrapper except three arrays: the column lists
(6,336 bits), the check store and the basis. We keep these in flops because they are read in
parallel, many words in the same cycle, which no one-port or 1R1W macro can serve:

* The column lists of the job's slot are picked combinationally from the flops. The walk and the
  join engine each read all six blocks of a different column in the same cycle, and the residual
  reads them the same way in its own step.
* The snapshot reads a whole block row of the check store per cycle, and a join reads and writes
  up to six checks in six different block rows in one cycle.
* The basis is read whole for every join, because the masked XOR takes all 64 pivot words at
  once, and the update cycle rewrites every pivot word that has a 1 at the new pivot row.

Putting any of them on macros would cost either the fixed step lengths or several copies of the
array.

Step lengths
------------

Every step is padded to its fixed length. The table shows where the cycles go in the worst case,
which is what sets the constants.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - step
     - cycles
     - worst case inside it
   * - residual and seeds
     - 64
     - 24 column reads, 4 cycles of rotate and accumulate pipeline, a scan of up to 33 seeds,
       about 62 cycles in all
   * - sweep
     - 48
     - 12 snapshot reads, 24 columns, and about 12 cycles of read, rotate and queue pipeline plus
       the end-of-sweep decision
   * - join
     - 8
     - pick, check read, merge and write back in the join engine, and the 6-cycle elimination
   * - finish
     - 40
     - 24 columns of patch and weight, about 30 cycles, plus the handoff to the egress

The joins dominate on a large cluster. A job that joins 64 qubits in four sweeps takes
``64 + 4·48 + 64·8 + 40 = 808`` cycles, inside the default POST_BUDGET of 1,000, while a small
cluster like the example of the interface specification is done in about 220 cycles. A sweep
always visits all 24 block columns, whatever the code's ``NB``, so its length does not depend on
the code or on how many marks it finds.
