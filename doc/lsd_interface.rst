Localized-statistics post-processor: interface specification
============================================================

``cbp_lsd_top`` sits in line with a decoder that speaks the syndrome, correction and posterior
export streams of ``cbp_top``. Corrections that the decoder converged, rejected or found all zero
pass through it unchanged. For a correction that the decoder could not converge, the
post-processor grows clusters around the checks that the correction leaves unsatisfied, orders
the qubits of each cluster by the decoder's posteriors and solves every cluster by GF(2)
elimination. A solved correction leaves with CONVERGED set and satisfies ``He = s`` exactly. A
correction that cannot be solved within the limits below leaves as the decoder sent it, and its
outcome code says why.

Syndromes pass through the block on their way to the decoder (``s_syn`` to ``m_syn``), and the
block keeps a copy of each, because the correction stream does not carry the syndrome.
Corrections (``s_cor``) and exports (``s_post``) come back from the decoder, and the final
corrections leave on ``m_cor`` for the Pauli-frame tracker or a window front end. The block has
its own registers and its own copy of the decoder's code tables, loaded from the decoder's
configuration images. It is usable alone and is not part of ``cbp_top``.

The block runs on the decoder's clock (``clk``) and has its own synchronous, active-low reset
(``rst_n``). Streams follow AXI4-Stream and the register port follows AXI4-Lite. The syndrome,
correction, status beat, export and configuration image formats are those of the calamander-bp
interface specification, and this document repeats only what the post-processor adds or checks.
Cycle numbers are rising edges of ``clk``. An event in cycle ``x`` is a transfer or decision
sampled at edge ``x``, and state that it changes shows its new value from cycle ``x + 1``.


Ports
-----

``cbp_lsd_top`` has no parameters. The ports are listed in their order in the module.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 575 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_awvalid``, ``s_axil_awaddr``, ``s_axil_awprot``
     - in
     - 1, 8, 3
     - AXI4-Lite write address, ``awprot`` is ignored
   * - ``s_axil_awready``
     - out
     - 1
     -
   * - ``s_axil_wvalid``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 1, 32, 4
     - write data and byte strobes
   * - ``s_axil_wready``
     - out
     - 1
     -
   * - ``s_axil_bvalid``, ``s_axil_bresp``
     - out
     - 1, 2
     - write response, ``OKAY`` or ``SLVERR``
   * - ``s_axil_bready``
     - in
     - 1
     -
   * - ``s_axil_arvalid``, ``s_axil_araddr``, ``s_axil_arprot``
     - in
     - 1, 8, 3
     - read address, ``arprot`` is ignored
   * - ``s_axil_arready``
     - out
     - 1
     -
   * - ``s_axil_rvalid``, ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 1, 32, 2
     - read data and response
   * - ``s_axil_rready``
     - in
     - 1
     -
   * - ``irq``
     - out
     - 1
     - level interrupt, high in every cycle in which ``ERROR & IRQ_ENABLE`` is nonzero
   * - ``s_cfg_tvalid``, ``s_cfg_tdata``, ``s_cfg_tlast``
     - in
     - 1, 64, 1
     - configuration stream, one decoder image of 989 beats per packet
   * - ``s_cfg_tready``
     - out
     - 1
     -
   * - ``s_syn_tvalid``, ``s_syn_tdata``, ``s_syn_tlast``, ``s_syn_tuser``
     - in
     - 1, 64, 1, 17
     - syndromes from the host or a window front end, ``tuser = {slot, seq[15:0]}``
   * - ``s_syn_tready``
     - out
     - 1
     -
   * - ``m_syn_tvalid``, ``m_syn_tdata``, ``m_syn_tlast``, ``m_syn_tuser``
     - out
     - 1, 64, 1, 17
     - the same syndromes to the decoder's ``s_syn``
   * - ``m_syn_tready``
     - in
     - 1
     -
   * - ``s_cor_tvalid``, ``s_cor_tdata``, ``s_cor_tlast``, ``s_cor_tuser``
     - in
     - 1, 64, 1, 17
     - corrections from the decoder's ``m_cor``, ``tuser = {status, seq[15:0]}``
   * - ``s_cor_tready``
     - out
     - 1
     - high in every cycle outside reset
   * - ``s_post_tvalid``, ``s_post_tdata``, ``s_post_tlast``, ``s_post_tuser``
     - in
     - 1, 64, 1, 16
     - posterior exports from the decoder's ``m_post``, ``tuser = seq[15:0]``
   * - ``s_post_tready``
     - out
     - 1
     -
   * - ``m_cor_tvalid``, ``m_cor_tdata``, ``m_cor_tlast``, ``m_cor_tuser``
     - out
     - 1, 64, 1, 21
     - final corrections, ``tuser = {outcome[3:0], status, seq[15:0]}``
   * - ``m_cor_tready``
     - in
     - 1
     -

The define ``CBP_LANES`` (64 unless set) builds the lane-parallel datapaths narrower, as in the
decoder. The stream formats keep 64 lanes per block column in every build, and an image whose
``Z`` exceeds the lane count fails with code RANGE. The product is the 64-lane build.


Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets of the 8-bit address space. Unused bits
read 0 and ignore writes, and byte strobes are honoured. An access to an offset not listed below,
including one that is not a multiple of 4, gets ``SLVERR`` with read data 0 and has no effect.
Every other access gets ``OKAY``, and a write to a read-only register has no effect.

The port handles one write and one read at a time. ``s_axil_awready`` is high while the port
holds no write address and no write response is pending, ``s_axil_wready`` likewise for write
data, and ``s_axil_arready`` is high while no read response is pending. The write address and
write data may come in either order. A write takes effect at the end of the cycle in which its
``B`` response becomes valid. A read returns the value its register holds in the cycle its
address is accepted, so a write or an event in that same cycle is seen only by later reads.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``ID``
     - RO
     - 0x43424C31
     - block identifier
   * - 0x04
     - ``CONTROL``
     - RW
     - 0
     - [0] BYPASS (every correction passes through), [1] NO_EXPORT (the decoder has no export
       stream), [2] LOAD_BANK (bank that the next image loads into), [8] CLEAR_COUNTERS (write 1
       to clear every counter, reads 0)
   * - 0x08
     - ``STATUS``
     - RO
     - 0
     - [0] LOADING (an image is being received or checked), [1] ENGINE_BUSY (a job is in the
       engine), [13:8] COR_COUNT (entries of the correction queue in use, 0 to 51),
       [21:16] SYN_COUNT (entries of the syndrome queue in use, 0 to 48)
   * - 0x0C
     - ``ERROR``
     - RW1C
     - 0
     - [13:0] sticky flags, one per event in the table of counters below
   * - 0x10
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [13:0] one enable per ``ERROR`` bit
   * - 0x14
     - ``POST_BUDGET``
     - RW
     - 1000
     - [9:0] deadline of a correction in cycles, stored as at least 64
   * - 0x18
     - ``LEVEL_SHIFT``
     - RW
     - 4
     - [2:0] right shift that turns a reliability key into a level
   * - 0x1C
     - ``SLOT_CODES``
     - RO
     - 0xFFFF
     - table code of each slot, bits ``[4i+3:4i]`` with ``i = 2·bank + slot``
   * - 0x20
     - ``LOAD_RESULT``
     - RO
     - 0
     - last finished load: [3:0] code, [4] slot, [5] bank, [8] DONE (a load has finished since
       reset)
   * - 0x24
     - ``CAPABILITY``
     - RO
     - 0x40402040
     - [7:0] lanes (64), [15:8] SEEDS_MAX (32), [23:16] K_MAX (64), [31:24] R_MAX / 2 (64)
   * - 0x40 + 4n
     - counters
     - RO
     - 0
     - counter ``n``, 0 to 17, listed below

``CAPABILITY`` reads 0x40402002 in a build with ``CBP_LANES = 2``.

A write to ``POST_BUDGET`` is merged with its byte strobes and then stored as 64 if the result
is below 64. ``STATUS.LOADING`` is set from the cycle after the first beat of an image is
accepted up to and including the cycle its code becomes final, which are cycles ``f + 1`` to
``x + 8`` under Load timing in Code tables and loading. ``ENGINE_BUSY`` is set from the cycle
after a job starts up to and including the cycle its result is taken by the egress.
``COR_COUNT`` and ``SYN_COUNT`` count an entry from the cycle after the first beat that takes it
up to and including the cycle that frees it.

Counters are 32 bits and saturate at 0xFFFFFFFF. ``CLEAR_COUNTERS`` clears every counter in the
cycle the write takes effect and wins over an increment in that cycle, which is lost. A set and
a write-1-to-clear of one ``ERROR`` bit in the same cycle leave the bit set. ``irq`` is
combinational from ``ERROR`` and ``IRQ_ENABLE``, with no register in between (see Reset for its
first reset cycle).

Each correction captures BYPASS, NO_EXPORT, ``POST_BUDGET`` and ``LEVEL_SHIFT`` in the cycle its
status beat is accepted on ``s_cor`` and uses only that copy. A write that takes effect in that
cycle is not seen by it. LOAD_BANK is sampled in the cycle the first beat of an image is accepted,
again before a write of that cycle.

Counters and error flags
~~~~~~~~~~~~~~~~~~~~~~~~

Every counter and ``ERROR`` bit changes at the end of the cycle of its event, given in the last
column. Counters 0 to 11 count outcomes, which are described under Outcomes. An ``ERROR`` bit has
the name of its counter without ``CNT_``, except bit 13, which is LOAD.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 62

   * - offset
     - counter
     - ERROR bit
     - event
   * - 0x40
     - ``CNT_PASSED``
     -
     - status beat with outcome PASSED accepted on ``m_cor``
   * - 0x44
     - ``CNT_BYPASS``
     -
     - status beat with outcome BYPASS accepted on ``m_cor``
   * - 0x48
     - ``CNT_SOLVED``
     -
     - status beat with outcome SOLVED accepted on ``m_cor``
   * - 0x4C
     - ``CNT_SEEDS_FULL``
     - 0
     - status beat with outcome SEEDS_FULL accepted on ``m_cor``
   * - 0x50
     - ``CNT_ROWS_FULL``
     - 1
     - status beat with outcome ROWS_FULL accepted on ``m_cor``
   * - 0x54
     - ``CNT_PIVOTS_FULL``
     - 2
     - status beat with outcome PIVOTS_FULL accepted on ``m_cor``
   * - 0x58
     - ``CNT_STUCK``
     - 3
     - status beat with outcome STUCK accepted on ``m_cor``
   * - 0x5C
     - ``CNT_DEADLINE``
     - 4
     - status beat with outcome DEADLINE accepted on ``m_cor``
   * - 0x60
     - ``CNT_TABLE_INVALID``
     - 5
     - status beat with outcome TABLE_INVALID accepted on ``m_cor``
   * - 0x64
     - ``CNT_TABLE_LOADING``
     - 6
     - status beat with outcome TABLE_LOADING accepted on ``m_cor``
   * - 0x68
     - ``CNT_TABLE_MISMATCH``
     - 7
     - status beat with outcome TABLE_MISMATCH accepted on ``m_cor``
   * - 0x6C
     - ``CNT_NO_SYNDROME``
     - 8
     - status beat with outcome NO_SYNDROME accepted on ``m_cor``
   * - 0x70
     - ``CNT_COR_CUT``
     - 9
     - a correction packet is discarded, in the cycle it is judged cut
   * - 0x74
     - ``CNT_POST_CUT``
     - 10
     - an export packet is discarded, in the cycle it is judged cut
   * - 0x78
     - ``CNT_SYN_BAD``
     - 11
     - a syndrome copy is closed as bad, in the cycle of its ``tlast``
   * - 0x7C
     - ``CNT_SYN_DROPPED``
     - 12
     - a match drops ``k > 0`` syndrome entries, in cycle ``a + 1`` of the correction. The
       counter adds ``k``
   * - 0x80
     - ``CNT_EXPORT_FREED``
     -
     - an export buffer is released as stray (rule (c) of Export buffers)
   * - 0x84
     - ``CNT_LOADS``
     - 13
     - a load finishes, in the cycle its code becomes final. The ``ERROR`` bit (LOAD) is set
       only when the code is not OK

A beat that closes one packet by its sequence number and is itself a one-beat packet that fails
(see Framing) discards two packets in one cycle. That cycle counts once.


Syndrome path
-------------

Syndrome beats go from ``s_syn`` to ``m_syn`` unchanged and in order through a register slice of
two beats. ``m_syn_tvalid`` is high whenever the slice holds a beat. ``s_syn_tready`` is high
when the slice holds fewer than two beats, unless the syndrome queue rule below holds it low or
the block is in reset. A beat accepted on ``s_syn`` in cycle ``x`` is offered on ``m_syn`` from
cycle ``x + 1``.

The tap also writes every beat it accepts into the syndrome queue, which holds 48 packets. A
packet's first beat takes a free entry, and its sequence number and slot come from that beat's
``tuser``. The entry is closed at the beat with ``tlast``. Beats past the twelfth are forwarded
but not stored. The copy is good when it has exactly 12 beats, ``tlast`` on the twelfth and the
same ``tuser`` on every beat, which are the decoder's own tag checks. A copy that fails is kept,
marked bad, and counted in ``CNT_SYN_BAD`` at its ``tlast``, so that a correction whose syndrome
the tap did not see whole is never processed.

``s_syn_tready`` is low while every entry is in use and no packet is open. An entry is in use
from its first beat until the correction it is bound to leaves (see Matching), and it is free
again from the cycle after that.


Corrections and exports from the decoder
----------------------------------------

Framing
~~~~~~~

Both input streams from the decoder are framed by ``tlast`` and checked, so that a packet cut by
a reset of either block never shifts the framing of the packets after it. A packet is the beats
from its first beat up to and including ``tlast``, and its sequence number is ``tuser[15:0]`` of
its first beat.

.. list-table::
   :header-rows: 1

   * - stream
     - good packet
   * - ``s_cor``
     - exactly 25 beats, ``tlast`` on beat 24 only, ``tuser[16]`` clear on beats 0 to 23 and
       set on beat 24, ``tuser[15:0]`` equal on every beat
   * - ``s_post``
     - exactly 216 beats, ``tlast`` on beat 215 only, ``tuser`` equal on every beat

A packet that is not good is cut. It is discarded and counted in ``CNT_COR_CUT`` or
``CNT_POST_CUT`` in the cycle it is judged:

* A beat whose sequence number differs from its packet's closes that packet as cut, in the
  cycle of the beat, and starts a new packet. The new packet takes over the cut packet's queue
  entry or export buffer.
* A packet whose last beat index (24 for a correction, 215 for an export) arrives without
  ``tlast`` is cut in that cycle. Its later beats are dropped up to ``tlast``, unless a beat with
  another sequence number starts a new packet first. Dropping them counts no further cut.
* A packet that ends at ``tlast`` with the wrong length or, for a correction, with the status
  flag on the wrong beats is cut in the cycle of ``tlast``.

The decoder's status beat fields that the block uses are SLOT (bit 16), BANK (17), CONVERGED
(18), REJECTED (19) and EXPORT_SKIPPED (22). The SEQ field of the status beat is not checked.

The correction queue
~~~~~~~~~~~~~~~~~~~~

The correction queue holds 51 corrections in arrival order. A correction takes an entry at its
first beat and its beats are stored as they arrive. A cut correction gives its entry back in the
cycle it is cut. An entry is freed in the cycle its status beat is accepted on ``m_cor``. A
correction whose first beat finds all 51 entries in use is cut at that beat, and the rest of its
packet is dropped up to ``tlast`` with no further count. An entry is in use up to and including
the cycle that frees it, so a first beat in that cycle at a full queue is cut too. None of this
can happen while the host follows the rules of this document (see Queue sizes).

Export buffers
~~~~~~~~~~~~~~

Two export buffers hold exports by sequence number. An export's first beat takes the
lowest-numbered free buffer. ``s_post_tready`` is low while no buffer is free and no export
packet is open, and in reset. A packet whose remaining beats are being dropped (see Framing)
counts as open, and the buffer it gave back is free, so its beats are never held. An export is
complete from the cycle after its ``tlast`` is accepted. A cut export frees its buffer, and its
sequence number is remembered as the last cut export (see Last cut export).

A buffer is released when its export is no longer needed. There are three rules:

(a) In the cycle ``a`` in which a correction with the export's sequence number is classified as
    anything but a job, unless a correction classified as a job in an earlier cycle carries that
    number in cycle ``a``.
(b) In the cycle the job of a correction with the export's sequence number ends, which is the
    cycle ``T`` in which the egress takes its result. A job that is passed through at its
    deadline without starting ends in the cycle it is dispatched as a pass-through, the first
    cycle at or after ``D`` in which it is the oldest entry not yet dispatched.
(c) In the first cycle in which the export is complete, no entry of the correction queue carries
    its sequence number, and a correction with another sequence number has been classified in an
    earlier cycle, in or after the cycle of the export's first beat. Such an export is stray and
    counts in ``CNT_EXPORT_FREED``.

Rules (a) and (b) act on every buffer with that sequence number, complete or still arriving. A
buffer that is still arriving is released in the cycle its ``tlast`` is accepted. An export
whose first beat is accepted in cycle ``a`` counts as arriving for the correction classified in
that cycle, both for rule (a) and as the classification of rule (c). An export whose first beat
is accepted in the cycle of a rule (b) release is not released by it, and is left to rule (c).
Rule (c) releases at most one buffer per cycle, the lower-numbered one first. A released buffer
is free from the next cycle.

A correction carries its sequence number in the queue from the cycle after its first beat up to
and including the cycle its status beat is accepted on ``m_cor``. A packet that is cut carries
its number from the cycle after its first beat up to and including the cycle it is cut, and a
packet that takes over a cut packet's entry carries its own from the cycle after its first beat,
like any other. So when a beat in cycle ``x`` cuts correction 0x40 by starting 0x41, 0x40 is
carried up to and including ``x`` and 0x41 from ``x + 1``. A packet whose first beat finds no
free entry carries no number.

A started job reads its buffer from its start ``s`` up to its ``T``, and only its own rule (b)
releases that buffer. Rules (a) and (c) leave it, because the job's queue entry carries its
number. A job with the same number that is passed through at its deadline in that time releases
the other buffers with that number by rule (b), but not this one. Rule (a) also leaves the
export of a job that is classified and still waiting, so a correction that repeats a job's
number (which a host error can cause) never takes the job's export. The buffers it leaves are
released by rule (b) of the job, or by rule (c).

Rule (c) does not depend on the order of sequence numbers, so a stray is released also when the
numbering restarts after a reset of the decoder. A stray that is complete and whose number no
queue entry carries is released no later than the cycle after the next classification of a
correction with any other number, or a cycle after that when the other buffer goes first.

We expect rule (c) to fire only after resets, under backpressure on ``s_post`` and for repeated
sequence numbers, because the decoder starts an export one cycle before the correction it
belongs to, and rule (a) or (b) releases it.

An export that is complete before the first beat of its own correction is accepted can be taken
for a stray by the classification of an earlier correction. A decoder in front of the block must
therefore start a correction before its export is complete, as ``cbp_top`` does. An export that
comes earlier can be released before its job starts, and the job then waits for it and is passed
through at its deadline with DEADLINE.


Matching and classification
---------------------------

Let ``a`` be the cycle in which the status beat of a good correction is accepted on ``s_cor``.
Matching and classification are decided in cycle ``a``.

Matching
~~~~~~~~

The sequence number of the correction is compared in cycle ``a`` with every closed syndrome
entry that is not yet matched. Entries are counted in queue order from the oldest, and the
first hit counts. An entry is closed from the cycle after its ``tlast`` is accepted, so an entry
that is still receiving its packet, including one whose ``tlast`` comes in cycle ``a`` itself,
takes no part. Found at depth ``k`` (``k = 0`` for the oldest unmatched entry), the ``k``
unmatched entries ahead of it are dropped, because the decoder lost those syndromes in a reset of
its own, and the hit entry is bound to the correction.
Not found, nothing is dropped or bound and the queue is kept, because the correction is a stale
one from before a reset of the post-processor. The bound entry and the entries it dropped are
freed in the cycle the correction's status beat is accepted on ``m_cor``.

Classification
~~~~~~~~~~~~~~

The first rule that applies gives the correction its class.

.. list-table::
   :header-rows: 1
   :widths: 6 60 34

   * - rule
     - condition
     - outcome
   * - 1
     - CONVERGED or REJECTED is set in the status beat
     - PASSED
   * - 2
     - BYPASS is set (captured copy)
     - BYPASS
   * - 3
     - no syndrome entry was found, or the bound entry is bad
     - NO_SYNDROME
   * - 4
     - slot ``{BANK, SLOT}`` is loading in cycle ``a``, or a load of that slot started in or after
       the cycle the correction's first beat was accepted
     - TABLE_LOADING
   * - 5
     - slot ``{BANK, SLOT}`` is not valid
     - TABLE_INVALID
   * - 6
     - otherwise
     - job

A job's export is present when a complete export with its sequence number is in a buffer that
has not been released. If both buffers hold one, the job uses buffer 0. Otherwise the export is
missing when the captured NO_EXPORT is set, when EXPORT_SKIPPED is set in the status beat, or
when the last cut export carries the job's sequence number. Otherwise the job waits for its
export. Presence and absence are judged afresh in every cycle until the job starts. Behind a
decoder built without its export stream, the host sets NO_EXPORT, because that decoder never
sets EXPORT_SKIPPED.

Last cut export
~~~~~~~~~~~~~~~

The last cut export is a single register. It takes the sequence number of every export that is
cut, in the cycle of the cut, and when one beat cuts two exports it keeps the second. Only reset
empties it. The single register leaves two weak cases:

* A second export cut before the waiting job has started replaces the first. The job then
  neither has nor misses its export, so it waits until its deadline and passes through with
  DEADLINE, although it could have run on the priors. This needs two cuts within one
  ``POST_BUDGET``, that is two resets of the decoder or two misframed exports.
* The register is not cleared when it is used. When the sequence numbers have wrapped and a job
  carries the number of the last cut export again, with no export cut in between, the job counts
  its export as missing from its status beat on. It starts on the priors as soon as the engine
  is idle, unless its export is already complete by then.

Neither case changes a correction wrongly. The first loses a job, and the second orders one
job's qubits by the priors instead of the posteriors.


The job
-------

A job is bit-exact, so a reference model predicts every correction and outcome. It uses the
table slot ``{BANK, SLOT}`` of the status beat, with geometry ``Z``, ``MB`` and ``NB``, and the
blocks ``(r, c, s)`` of the image's non-PAD entries. Column ``c``'s list holds its blocks in
entry order, at most six. Check ``r·Z + i`` is adjacent to qubit ``c·Z + ((i + s) mod Z)``, so
the checks of qubit ``v = c·Z + j``, in list order, are ``r·Z + ((j − s) mod Z)`` for the blocks
``(r, s)`` of column ``c``'s list. ``e_v`` is bit ``j`` of column beat ``c`` of the correction,
and the syndrome bit of check ``r·Z + i`` is bit ``i`` of beat ``r`` of the syndrome copy. Only
``r < MB``, ``c < NB`` and lanes below ``Z`` take part. Bits in other lanes and columns are
ignored by the job and leave unchanged.

Step 1, residual. The residual syndrome of the decoder's answer is

    ``s'[r·Z + i] = s[r·Z + i] ⊕ (⊕ over blocks (r, c, s) of e[c·Z + ((i + s) mod Z)])``

for ``r < MB`` and ``i < Z``. If ``s'`` is zero, the tables cannot be the ones the decoder used,
and the job ends with TABLE_MISMATCH.

Step 2, seeds. The set bits of ``s'`` in check order (block row, then lane) are seeds 0, 1 and
so on. Seed ``k`` forms cluster ``k``: its check gets label ``k`` and local row ``k``, with
residual 1. More than 32 seeds (SEEDS_MAX) end the job with SEEDS_FULL.

Step 3, levels. Every qubit gets a reliability key. With an export, ``key_v = |M_v|`` when
``hd(M_v) = e_v`` and ``key_v = 0`` when they differ, where ``M_v`` is the qubit's 9-bit
posterior from the export, ``hd(x) = 1`` when ``x < 0``, and ``|−256| = 256``. Without an
export, ``key_v = |Λ_v|`` with ``Λ`` the slot's 8-bit prior. The level is
``min(15, key_v >> LEVEL_SHIFT)``. A qubit on which the decoder's correction and its final
posterior disagree therefore has level 0 and joins first.

Step 4, growth. Every check is either in no cluster or a member with a label and a local row.
Labels have roots, and at the start every label is its own root. When clusters merge, every
label whose root is one of the merged roots gets the least of them as its root, so the root of
a label is always one lookup away. A cluster (a root) is unsolved while the residual (step 5) is
nonzero on a local row whose label has that root. The threshold ``t`` starts at 0. The growth is
a series of sweeps, and each sweep does the following:

1. It takes a snapshot: the checks that are members of an unsolved cluster.
2. It walks the qubits in order of block column ``c = 0 … NB−1``, then lane ``j = 0 … Z−1``. A
   qubit is marked when one of its checks is in the snapshot. A marked qubit that has not
   joined yet is a candidate. A candidate whose level is at most ``t`` joins at once, and the
   qubits after it see its effect on membership and labels, while the snapshot and the marks
   stay fixed for the sweep.
3. A join of qubit ``v`` first gives each of its checks that is in no cluster, in list order,
   the next free local row. If that would need more than 128 local rows in all (R_MAX), the join
   is refused with ROWS_FULL. Otherwise every cluster that one of ``v``'s checks belonged to
   before the join merges into the least root label among them, and the new rows get that
   label. Then ``v``'s column, restricted to the local rows, is inserted into the basis (step 5).
   A column that would become the 65th pivot (past K_MAX) refuses the join with PIVOTS_FULL. A
   dependent column joins all the same and counts as a join.
4. A refused join ends the sweep and the job, with its outcome.
5. At the end of a sweep, in this order: if the residual is zero on every local row, the job
   ends with SOLVED. If the sweep saw no candidate, the job ends with STUCK. If no qubit
   joined, ``t`` becomes the least level among the candidates the sweep saw. Then the next sweep
   starts.

Joined qubits are marked too, but they are never candidates, so a cluster that cannot be
solved (its syndrome lies outside the column space of everything it can reach) ends with STUCK
and does not run to its deadline. Note that qubits next to a cluster that was solved in the
middle of a sweep can still join in that sweep, because the sweep works from its snapshot.

Step 5, elimination. The basis is a list of pivots. Pivot ``n`` has a pivot row, a vector over
the local rows and a combination, a set of pivot indices whose qubit columns XOR to the vector.
The basis is kept fully reduced, which means every pivot vector is zero at the pivot rows of all
other pivots. The residual is a vector over the local rows with its own combination, starting as
the seeds' rows with an empty combination. A column ``x`` is inserted as follows:

* ``x' = x ⊕ (⊕ of the pivot vectors p with x[row_p] = 1)``, and ``comb'`` is the XOR of their
  combinations.
* If ``x' = 0`` the column is dependent and nothing is stored.
* Otherwise it becomes pivot ``n`` (the next index) with its row at the lowest set row of
  ``x'`` and combination ``comb' ⊕ {n}``. Every earlier pivot vector and the residual that
  have a 1 at that row are XORed with ``x'``, and their combinations with the new one.

A local row that is added later is never adjacent to a qubit that joined before, because a join
makes all of the qubit's checks members, so the stored vectors stay exact as rows are added.

Result. At SOLVED the residual's combination names the pivots whose qubits are flipped, and the
new correction is ``e' = e ⊕ {those qubits}``. It satisfies every check of the syndrome, because
the joined qubits touch only local rows and every unsatisfied check of ``e`` is a seed. Any other
outcome leaves the correction as it came.

Example
~~~~~~~

Take a slot with ``Z = 4``, ``MB = 2``, ``NB = 3`` and the six entries ``(0,0,0)``,
``(1,0,1)``, ``(0,1,1)``, ``(1,1,0)``, ``(0,2,2)`` and ``(1,2,3)``, with ``LEVEL_SHIFT = 4``.
The true error is qubit 5 (column 1, lane 1), so the syndrome has checks 0 and 5 set. The
decoder gave up with ``e = 0``, and its export has posteriors 40, 90, 30, 70, 80, 20, 75, 85,
45, 95, 60 and 65 for qubits 0 to 11. All are positive and agree with ``e``, so the levels are
2, 5, 1, 4, 5, 1, 4, 5, 2, 5, 3 and 4.

Residual and seeds. ``s'`` is the syndrome itself, so check 0 is seed 0 (label 0, row 0) and
check 5 is seed 1 (label 1, row 1). The residual is ``{row 0, row 1}``.

Sweep 1, ``t = 0``. The snapshot is checks 0 and 5. The marked qubits in walk order are 0
(checks 0 and 7), 2 (checks 2 and 5), 5 (checks 0 and 5), 8 (checks 2 and 5) and 10 (checks 0
and 7), with levels 2, 1, 1, 2 and 3. None is at or below 0, so ``t`` rises to 1.

Sweep 2, ``t = 1``. Qubit 2 joins. Check 2 is new and gets row 2 with label 1, the root of
check 5. Its column is ``{row 1, row 2}``, which becomes pivot 0 at row 1 with combination
``{0}``. The residual has row 1 set, so it becomes ``{row 0, row 2}`` with combination ``{0}``.
Qubit 5 joins next. Its checks 0 and 5 belong to roots 0 and 1, which merge into root 0. Its
column ``{row 0, row 1}`` is reduced by pivot 0 to ``{row 0, row 2}`` with ``comb' = {0}``, and
it becomes pivot 1 at row 0 with combination ``{0, 1}``. The residual has row 0 set, so it
becomes zero with combination ``{0} ⊕ {0, 1} = {1}``. Qubits 8 and 10 are above ``t``.

The residual is zero, so the job ends with SOLVED and flips the qubit of pivot 1, qubit 5 (bit 1
of column beat 1), and WEIGHT becomes the prior of qubit 5. The job took two sweeps with 0 and 2
joins, so its result is presented ``64 + 48 + (48 + 2·8) + 40 = 216`` cycles after it
started. Had the export given qubit 10 the posterior −12, ``hd`` would disagree with ``e_10`` and
qubit 10 would join in sweep 1 at level 0.


Outcomes
--------

Every correction leaves with exactly one outcome code, in ``tuser[20:17]`` of its status beat on
``m_cor``. Only SOLVED changes the correction.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - code
     - name
     - meaning
   * - 0
     - PASSED
     - the decoder converged or rejected the syndrome (an all-zero syndrome comes back converged)
   * - 1
     - BYPASS
     - BYPASS was set
   * - 2
     - SOLVED
     - the job solved every cluster and the correction was patched
   * - 3
     - SEEDS_FULL
     - more than 32 unsatisfied checks
   * - 4
     - ROWS_FULL
     - a join needed a local row past 128
   * - 5
     - PIVOTS_FULL
     - a join needed a pivot past 64
   * - 6
     - STUCK
     - a sweep saw no candidate
   * - 7
     - DEADLINE
     - the job was cut at its deadline, or the correction reached the engine too late
   * - 8
     - TABLE_INVALID
     - the slot named in the status beat is not valid
   * - 9
     - TABLE_LOADING
     - the slot was being loaded, or a load of it started after the correction began to arrive
   * - 10
     - TABLE_MISMATCH
     - the decoder's correction already satisfies every check under the loaded tables
   * - 11
     - NO_SYNDROME
     - the syndrome copy was not found or is bad

The counter and ``ERROR`` bit of each outcome are in the table of counters under Registers.


Output correction stream
------------------------

Each correction that entered whole leaves on ``m_cor`` exactly once, in the order the
corrections arrived, as 24 column beats and one status beat. ``tuser[15:0]`` carries the
correction's sequence number on every beat, ``tuser[16]`` and ``tlast`` are set on the status
beat only, and ``tuser[20:17]`` carries the outcome on the status beat and 0 on the column beats.

The column beats and the status beat are the decoder's, bit for bit, unless the outcome is
SOLVED. For SOLVED the flipped qubits are XORed into the column beats, CONVERGED (bit 18) and
bit 23 of the status beat are set, and WEIGHT (bits 63:47) is recomputed for the new correction
as the decoder defines it:

    ``W = Σ Λ_v`` over qubits ``v = c·Z + j`` with ``c < NB``, ``j < Z`` and ``e'_v = 1``,

in two's complement, saturating to −65536 … 65535, with ``Λ`` from the slot's priors. All other
status bits stay as the decoder sent them, so bit 23 is set exactly on patched corrections.


Timing
------

The reference model predicts the cycle of every output beat. The rules below use ``a``, the
cycle a correction's status beat is accepted on ``s_cor``, and its deadline
``D = a + POST_BUDGET``, with the captured ``POST_BUDGET``.

Dispatch
~~~~~~~~

Entries are dispatched in queue order, at most one per cycle, to the egress and, for a job, to
the engine. The oldest entry not yet dispatched can be dispatched from cycle ``a + 2`` on:

* A correction that is not a job is dispatched in the first such cycle.
* A job is dispatched to the engine in the first such cycle before ``D`` in which the engine is
  idle and its export is present or missing. That cycle is the job's start ``s``.
* A job that has not started in a cycle before ``D`` is passed through with outcome DEADLINE.
  It is dispatched in the first cycle at or after ``D`` in which it is the oldest entry not yet
  dispatched.

The decoder starts an export one cycle before the correction it belongs to, so with
``s_post_tready`` high the export's last beat arrives up to 190 cycles after the status beat,
and a job behind the decoder usually starts in the cycle after its export is complete.

Job length
~~~~~~~~~~

Every step of a job takes a fixed number of cycles. The residual and the seeds take 64 cycles,
each growth sweep takes 48 cycles plus 8 for every qubit that joins in it (a refused join costs
its 8 cycles too), and a closing step of 40 cycles follows every outcome. A job with sweeps
``i = 1 … n`` and ``J_i`` joins in sweep ``i`` presents its result in cycle

    ``E = s + 64 + Σ_i (48 + 8·J_i) + 40``.

SEEDS_FULL and TABLE_MISMATCH have no sweep, so ``E = s + 104``. If ``E > D`` the job is cut,
and its result is presented in cycle ``D`` with outcome DEADLINE. A job with ``E = D`` is not
cut.

Egress
~~~~~~

The egress sends entries in queue order and holds at most one at a time. An entry that is not a
job is ready from its dispatch cycle, and a job from the cycle its result is presented (``E``,
or ``D`` when cut). The egress is free in a cycle in which it holds no entry or in which the
status beat of the entry it holds is accepted. It takes the next entry in the first cycle
``T`` at or after the entry is ready in which it is free. For a job, ``T`` is the cycle the
egress takes the engine's result, and the engine is idle from cycle ``T + 1``. The first beat is
offered in cycle ``T + 1``, and each later beat in the cycle after the previous one is accepted.
So with ``m_cor_tready`` held high, corrections leave back to back without an idle cycle.

For example, a converged correction whose status beat arrives in cycle ``a`` at an idle block is
dispatched and taken in cycle ``a + 2`` and offers its first beat in cycle ``a + 3``. If the last
beat of the example job's export is accepted in cycle ``a + 190``, the job starts at
``s = a + 191``, is taken at ``T = a + 407`` and offers its first beat in cycle ``a + 408``.

Deadline
~~~~~~~~

With ``m_cor_tready`` held high, the first beat of every correction is offered no later than
cycle ``a + POST_BUDGET + 25`` while ``POST_BUDGET`` is not lowered with corrections queued, and
its status beat leaves no later than ``a + POST_BUDGET + 49``. This holds because every entry is
ready by its ``D``, the decoder's corrections arrive at least 25 cycles apart, and the egress
spends exactly 25 cycles on each.

A correction behind a job that captured a larger ``POST_BUDGET`` can leave later than its own
bound, because entries are dispatched and sent in queue order. The bound that holds at every
setting is a chain over the corrections in arrival order. The first beat of correction ``j`` is
offered no later than cycle ``B_j``, and its status beat leaves no later than ``B_j + 24``,
where ``P_j`` is its captured ``POST_BUDGET`` and

* ``B_j = a_j + P_j + 25`` when every earlier correction has been freed in or before cycle
  ``a_j``,
* ``B_j = max(a_j + P_j + 25, B_(j−1) + 25)`` otherwise, with ``B_(j−1)`` the bound of the
  correction before it.

For example, if job A captures 1,000 and correction B arrives 25 cycles behind it with 64, B's
first beat is due by ``a_A + 1,050`` rather than ``a_B + 89``. While ``POST_BUDGET`` is not
lowered with corrections queued, every ``B_j`` is ``a_j + P_j + 25``.

A window front end in front of this block and the decoder needs a ``TIMEOUT`` above the
decoder's ``BUDGET`` plus ``POST_BUDGET`` plus 50. With the reset values of all three blocks this
means raising ``TIMEOUT`` from 2048 to at least 2201, or lowering ``POST_BUDGET``.

Queue sizes
~~~~~~~~~~~

With ``m_cor_tready`` held high, at most 44 corrections are in the correction queue at any
``POST_BUDGET``, and the syndrome queue does not fill. When ``m_cor`` is back-pressured, the
syndrome queue fills first and holds ``s_syn``, and the decoder can then return at most the 48
corrections of the queued syndromes and three stale ones after a reset of the post-processor
alone, which the 51 entries of the correction queue hold. So ``s_cor_tready`` never needs to
fall.


Flow control
------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - port
     - ready is low
   * - ``s_cor_tready``
     - only in reset
   * - ``s_post_tready``
     - while no export buffer is free and no export packet is open, and in reset
   * - ``s_syn_tready``
     - while the slice holds two beats, while every syndrome entry is in use and no packet is
       open, and in reset
   * - ``s_cfg_tready``
     - during a load hold-off, for 3 cycles after each ordering beat, for 8 cycles after an
       image's ``tlast``, and in reset (see Code tables and loading)

A back-pressured ``m_cor`` stalls only the egress. The queues take the decoder's corrections and
exports meanwhile, deadlines keep running, and a job's result waits for the egress. A result
presented by its deadline keeps its outcome however long it waits. A back-pressured ``m_syn``
stalls the slice and so ``s_syn``. Every output stream holds its valid and data until the
transfer, as AXI4-Stream requires.


Code tables and loading
-----------------------

The block keeps two banks of two slots, like the decoder, and bank ``b`` mirrors the decoder's
bank ``b``, because every status beat names the bank and slot it was decoded on. It loads the
decoder's configuration image as it is. From the header it takes SLOT, ``Z``, ``MB``, ``NB``,
NNZ and BEATS, and from the image the ordering entries, the priors and the trailer's CRC. The
column map and the memory strengths are covered by the CRC and otherwise dropped. The column
lists of step 4 are built from the non-PAD entries in entry order.

An image loads into the bank given by LOAD_BANK, sampled at its first beat, and into the slot
given by bit 16 of its first beat, also when the image fails FRAME. The checks and codes are the
decoder's, except that the column map and the ordering constraints are not checked, so codes 4,
8 and 9 never appear. The code kept for the slot is the smallest failing one, or 0.

.. list-table::
   :header-rows: 1
   :widths: 6 14 80

   * - code
     - name
     - failing condition
   * - 0
     - OK
     - every check passed
   * - 1
     - FRAME
     - ``tlast`` on a beat other than 988, or MAGIC is not 0xCB50
   * - 3
     - RANGE
     - a header field outside its legal values (``Z`` 1 to the lane count, ``MB`` 1 to 12,
       ``NB`` 1 to 24, NNZ 1 to 96, BEATS 1 to 12), nonzero header bits [63:44] or trailer bits
       [63:32], a non-PAD entry with ``r ≥ MB``, ``c ≥ NB`` or ``s ≥ Z``, or a non-PAD entry in
       an ordering beat at or above BEATS
   * - 5
     - DUPLICATE
     - two non-PAD entries with the same ``(r, c)``
   * - 6
     - COUNT
     - the number of non-PAD entries differs from NNZ
   * - 7
     - COL_WEIGHT
     - a block column with more than six entries
   * - 10
     - CRC
     - the trailer's CRC-32 differs from the one computed over beats 0 to 987
   * - 14
     - LOADING
     - a load of this slot is in progress
   * - 15
     - EMPTY
     - never loaded since reset

When ``tlast`` comes early, the checks that need the missing beats are not evaluated and the
code is FRAME. Beats after beat 988 are accepted and dropped up to ``tlast``.

Load timing. Let the first beat be accepted in cycle ``f`` and ``tlast`` in cycle ``x``. The slot
reads LOADING and is invalid from cycle ``f + 1``. The loader takes the four entries of an
ordering beat one per cycle, so after an ordering beat (image beats 4 to 27) accepted in cycle
``y`` without ``tlast``, ``s_cfg_tready`` is low in cycles ``y + 1`` to ``y + 3``. It is also low
in cycles ``x + 1`` to ``x + 8`` while the checks finish. The code becomes final in cycle
``x + 8``, so that ``LOAD_RESULT``, ``SLOT_CODES``, ``CNT_LOADS`` and ``ERROR.LOAD`` change at
the end of that cycle, and the slot is valid from cycle ``x + 9`` if the code is OK.

Hold-off. ``s_cfg_tready`` is also low in every cycle in which a correction names the image's
bank in BANK, from the cycle after its status beat is accepted on ``s_cor`` up to and including
the cycle its status beat is accepted on ``m_cor``. The image's bank is the sampled one for an
image in progress, and LOAD_BANK as it reads in that cycle for an image not yet started. So a
load never starts, and an image in progress pauses, while a correction of that bank waits in the
queue or runs in the engine. Because BANK is known only at the status beat, a load can start
while a correction is still arriving. Rule 4 of Classification passes such a correction through
with TABLE_LOADING.

The pause after an ordering beat, the eight cycles after ``tlast`` and the hold-off simply
overlap. ``s_cfg_tready`` is low while any of them holds, and the pause and the eight cycles run
their fixed lengths whatever the hold-off does, so a hold-off never lengthens them. For example,
if an ordering beat is accepted in cycle ``y`` and a hold-off covers cycles ``y + 2`` to
``y + 10``, the next beat can be accepted in cycle ``y + 11``.

The host's loading rule. The block cannot see which tables the decoder used, so the host keeps
the two copies equal. It sends the same image to both blocks. It starts the post-processor's load
of bank ``b`` only after the decoder has accepted the first beat of its own load of bank ``b``,
which the decoder accepts only when no syndrome refers to that bank. It swaps the decoder's banks
only after both loads are final. A host that breaks this rule can get a correction marked
CONVERGED that does not satisfy the decoder's code.


Reset
-----

While ``rst_n`` is low no port accepts a transfer, and every ready and valid output is low.
Reset returns every register to its reset value, clears the counters and ``ERROR``, makes all
four slots EMPTY, empties both queues, the slice and the export buffers, stops the job and the
load in progress, drops the correction being sent on ``m_cor``, and forgets the last cut export.
RAM contents are not relied on. One cycle of reset is a full reset. In the first cycle of a
reset ``irq`` still follows ``ERROR`` and ``IRQ_ENABLE`` as they were before it, which in the
first cycle of the power-on reset are the flops' power-on values, so ``irq`` can be high there.
It is low from the second cycle of reset on. In the first cycle after ``rst_n`` rises,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_cfg_tready``, ``s_syn_tready``,
``s_cor_tready`` and ``s_post_tready`` are high.

An AXI4-Lite transfer that reset cuts is dropped with no effect, and no response for it appears
after reset. On every stream, a packet cut by reset is forgotten, so the next beat after reset
starts a new packet. A correction cut on ``m_cor`` is not sent again, and the tracker sees a
packet without ``tlast`` followed by the next correction.

Reset of the post-processor alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder runs on and may still send corrections of syndromes that the tap saw before the
reset, and the rest of a correction or export it was sending.

* The rest of a packet arrives as a packet of the wrong length and is cut.
* A whole correction whose syndrome the tap did not see is not found, so it passes through with
  NO_SYNDROME and the queue is kept.
* A syndrome packet cut by the reset leaves part of it in the decoder (and up to two beats in the
  slice are lost). The decoder joins it with the beats that follow, and whatever it makes of them,
  the tap's copy of those beats fails its checks, so that correction passes through with
  NO_SYNDROME or is rejected by the decoder and passes with PASSED.

Post-processing resumes with the first correction whose syndrome the tap saw whole.

Reset of the decoder alone
~~~~~~~~~~~~~~~~~~~~~~~~~~

* The syndromes the decoder held are lost. Their entries are dropped, and counted in
  ``CNT_SYN_DROPPED``, when the next correction is found deeper in the queue.
* The correction the decoder was sending is cut when the next correction's first beat arrives
  with another sequence number. Until then it holds its queue entry.
* The export the decoder was sending is cut when the next export begins. A job that waits for
  it starts without it once the cut is seen, or passes through at its deadline.
* The rest of a syndrome packet that the host was sending reaches the decoder as a short packet,
  which the decoder rejects. Its correction finds the tap's good copy and passes with PASSED.
* The decoder's slots are invalid after its reset, so its corrections come back rejected and
  pass with PASSED until the host has reloaded and swapped the decoder's tables under the
  loading rule above.

Sequence numbers. The block tells corrections apart by sequence number only, and a stale
syndrome entry with a reused number would give a correction the wrong syndrome. So, after a
reset of the decoder in which the post-processor is not reset, the syndrome source must not
send, within its next 64 syndromes, a sequence number that one of its last 64 syndromes before
the reset carried. A source that counts on through the decoder's reset meets this rule. A window
front end reset together with the decoder restarts its numbering, so the post-processor is
reset with them. A reset of the window front end alone needs no rule, because the decoder still
answers every syndrome sent before it, and those entries are matched and freed in order before a
reused number can meet them.


Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requests
     - outcome
   * - the first beat of an image of slot ``q`` and the first beat of a correction that names
       ``q`` in one cycle
     - the correction passes with TABLE_LOADING
   * - the first beat of an image and the status beat of a correction of the image's bank in one
       cycle
     - the load starts. The correction holds off the rest of the image from the next cycle, and
       it is TABLE_LOADING if it names the slot being loaded
   * - a load's code becoming final in cycle ``x + 8`` and the status beat of a correction of that
       slot in the same cycle
     - the correction sees the slot LOADING and passes with TABLE_LOADING
   * - a register write that takes effect in the cycle of a status beat on ``s_cor``
     - the correction captures the old settings
   * - LOAD_BANK written in the cycle of an image's first beat
     - the image loads into the old bank
   * - the status beat of a job and the last beat of its export in one cycle
     - the export is present from the next cycle, so the job can use it
   * - the status beat of a correction that is not a job and the last beat of its export in one
       cycle
     - rule (a) releases the buffer, free from the next cycle
   * - two complete exports with one sequence number
     - the job uses buffer 0, and both buffers are released together by rule (a) or (b)
   * - an export buffer released in the cycle an export's first beat arrives
     - the buffer is free only from the next cycle, so the beat waits unless the other buffer is
       free
   * - the first beat of an export and the status beat of a correction in one cycle ``a``
     - the export counts as arriving for that correction. Export 0x200 beginning in the cycle of
       the status beat of converged correction 0x200 is released at its ``tlast`` by rule (a).
       A correction with another number counts for rule (c) of the export
   * - a stray export that is complete when a correction with another number is classified in
       cycle ``a``
     - rule (c) releases the buffer in cycle ``a + 1`` at the earliest, and it is free from
       ``a + 2``. For example, stray export 0x6000 is released in ``a + 1`` when correction 0x0001
       is classified in ``a``, and an export whose first beat comes in ``a + 1`` waits
   * - the first beat of an export in the cycle a job with its number ends or is passed through
       at its deadline
     - rule (b) does not release it, and the buffer waits for rule (c)
   * - a correction that is not a job, classified in cycle ``a`` while a queue entry classified
       as a job carries its number
     - rule (a) does not act. The buffers with that number stay for rule (b) of the job, or for
       rule (c)
   * - a job passed through at its deadline while a started job with the same number still
       holds its buffer
     - rule (b) of the passed job releases the other buffers with that number, not the started
       job's
   * - a beat in cycle ``x`` that cuts an open correction by its new sequence number, and
       rule (c)
     - the cut packet carries its number up to and including cycle ``x``, and the new packet
       carries its own from ``x + 1``
   * - the first beat of a correction in the cycle an entry is freed, with all 51 entries in use
     - the correction is cut at that beat, because the entry is in use up to and including its
       freeing cycle
   * - a syndrome entry whose ``tlast`` is accepted in the cycle ``a`` of a correction
     - the entry takes no part in that correction's match
   * - a beat that cuts an open export or correction by its new sequence number
     - the new packet takes over the cut packet's buffer or queue entry in that cycle
   * - a correction whose sequence number is in two unmatched syndrome entries
     - the older entry is bound, the newer one stays unmatched
   * - a syndrome entry freed in the cycle a new syndrome's first beat arrives at a full queue
     - the beat waits one cycle, because the entry is free from the next cycle
   * - a job that becomes able to start in cycle ``D``
     - it passes through with DEADLINE
   * - a job whose result is due in exactly cycle ``D``
     - the job keeps its own outcome
   * - a job's result presented in the cycle the egress takes its previous entry's last beat
     - the egress takes the result in that cycle
   * - EXPORT_SKIPPED set while a complete export with the same sequence number is present
     - the job uses the export
   * - a cut export recorded in cycle ``x`` while a job waits for it
     - the job can start from cycle ``x + 1`` without the export
   * - two exports cut one after another while a job waits for the first
     - only the last cut is remembered, so the job waits for its export until its deadline (see
       Last cut export)
   * - ``CLEAR_COUNTERS`` and an increment in one cycle
     - the counter reads 0 afterwards
   * - a write-1-to-clear of an ``ERROR`` bit in the cycle the bit is set
     - the bit stays set
   * - a counter read in the cycle of its event
     - the read returns the value before the event
   * - an AXI4-Lite read and a write of one register in one cycle
     - the read returns the value before the write
   * - two packets discarded on one stream in one cycle
     - the cut counter counts once
