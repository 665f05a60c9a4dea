calamander-bp interface specification
=====================================

calamander-bp decodes syndromes of quasi-cyclic CSS codes with flooding normalized min-sum,
extended with per-qubit memory strengths and relay legs. This document gives everything that
is visible at the ports and registers, bit by bit and cycle by cycle, so that a testbench and a
reference model can be written from it alone. The microarchitecture behind it is described in
``architecture.rst``.

The block has one clock (``clk``) and one synchronous, active-low reset (``rst_n``). All
streams follow AXI4-Stream and the register port follows AXI4-Lite. A transfer happens in a
cycle where valid and ready are both high at the rising edge of ``clk``.

Throughout, cycle numbers are rising edges of ``clk``. "In cycle x" means the value sampled at
edge x.


Codes
-----

A code slot holds a base matrix of ``MB`` block rows (1 to 12) and ``NB`` block columns (1 to 24)
with circulant size ``Z`` (1 to 64). Each nonzero entry (block) ``(r, c, s)`` is a single shifted
identity: check ``r·Z + i`` is connected to qubit ``c·Z + ((i + s) mod Z)`` for every lane
``i < Z``. A code has 1 to 96 blocks and every block column holds at most six blocks. Two blocks
never share a position ``(r, c)``.

Qubit ``c·Z + j`` is carried in lane ``j`` of block column ``c``, and check ``r·Z + i`` in lane
``i`` of block row ``r``. Lanes at or above ``Z``, block rows at or above ``MB`` and block columns
at or above ``NB`` are idle. They are ignored on input and are zero on output.

Each table bank (0 and 1) holds two slots, slot 0 for X and slot 1 for Z syndromes. One bank is
active. Syndromes decode on the active bank and the configuration stream loads the inactive one.


Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 575 MHz target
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
     - level interrupt, high while ``ERROR & IRQ_ENABLE`` is nonzero
   * - ``s_cfg_tvalid``, ``s_cfg_tdata``, ``s_cfg_tlast``
     - in
     - 1, 64, 1
     - configuration stream, one table image per packet
   * - ``s_cfg_tready``
     - out
     - 1
     - 
   * - ``s_syn_tvalid``, ``s_syn_tdata``, ``s_syn_tlast``, ``s_syn_tuser``
     - in
     - 1, 64, 1, 17
     - syndrome stream, 12 beats per syndrome, ``tuser = {slot, seq[15:0]}``
   * - ``s_syn_tready``
     - out
     - 1
     - 
   * - ``m_cor_tvalid``, ``m_cor_tdata``, ``m_cor_tlast``, ``m_cor_tuser``
     - out
     - 1, 64, 1, 17
     - correction stream, 24 correction beats and one status beat, ``tuser = {status, seq[15:0]}``
   * - ``m_cor_tready``
     - in
     - 1
     - 
   * - ``m_post_tvalid``, ``m_post_tdata``, ``m_post_tlast``, ``m_post_tuser``
     - out
     - 1, 64, 1, 16
     - posterior export stream, 216 beats per decode, ``tuser = seq[15:0]``
   * - ``m_post_tready``
     - in
     - 1
     - 

Build parameters
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``RELAY``
     - 1
     - memory blend, strength tables and up to eight legs; with 0 the posterior update is plain
       min-sum (``μ = Λ``), ``LEGS`` reads 1 and strength words in images are checked and dropped
   * - ``POSTERIOR_EXPORT``
     - 1
     - export stream and its buffer; with 0 ``m_post_tvalid`` is never asserted

The minimal build sets both to 0. The port list is the same in both builds.

The define ``CBP_LANES`` (64 unless set, a power of two) builds fewer lanes per slot. We use
it only for layout and the gate-level check, and the product is the 64-lane build. In a
reduced build ``CAPABILITY[15:8]`` reads the lane count, and the loader refuses an image whose
Z exceeds it with code RANGE, as it refuses Z above 64 in the product.


Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets. Unused bits read 0 and ignore writes.
Byte strobes are honoured. An access to an offset not listed below, including one that is not a multiple of 4, gets
``SLVERR`` (read data 0) and has no effect. All other accesses get ``OKAY``, and a write to a
read-only register has no effect.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 12 50

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``ID``
     - RO
     - 0x43425031
     - block identifier
   * - 0x04
     - ``CAPABILITY``
     - RO
     - see below
     - [0] RELAY, [1] POSTERIOR_EXPORT, [7:4] maximum LEGS (8 or 1), [15:8] maximum Z (64),
       [20:16] maximum NB (24), [27:24] maximum MB (12)
   * - 0x08
     - ``CONTROL``
     - WO
     - 0
     - [0] SWAP: request a bank swap, [1] CLEAR_COUNTERS: clear all counters. Both act in
       the cycle the write takes effect and read as 0.
   * - 0x0C
     - ``STATUS``
     - RO
     - 0
     - [0] ACTIVE_BANK, [1] LOADING (a load is in progress), [2] HOLD_OFF (the inactive bank
       is referenced by a queued or decoding syndrome, so the configuration stream is held off),
       [3] BUSY (a syndrome is being decoded or its result waits for the egress, set from its
       decode start ``d0`` up to and including its handoff ``h``), [4] QUEUED (a complete
       syndrome waits in the ingress), [8] bank 0 slot 0 valid, [9] bank 0 slot 1 valid,
       [10] bank 1 slot 0 valid, [11] bank 1 slot 1 valid
   * - 0x10
     - ``ERROR``
     - RW1C
     - 0
     - sticky flags: [0] SWAP_REFUSED, [1] TABLE (a load failed a check), [2] TAG (a syndrome
       was rejected), [3] SEQ_GAP, [4] LATE, [5] EXPORT_SKIP
   * - 0x14
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [5:0] one enable per ``ERROR`` bit
   * - 0x18
     - ``LOAD_RESULT``
     - RO
     - 0
     - result of the last finished load: [3:0] code, [4] slot, [5] bank, [8] DONE (a load
       has finished since reset)
   * - 0x1C
     - ``SLOT_CODES``
     - RO
     - 0xFFFF
     - table code of each slot: [3:0] bank 0 slot 0, [7:4] bank 0 slot 1, [11:8] bank 1
       slot 0, [15:12] bank 1 slot 1
   * - 0x20
     - ``BUDGET``
     - RW
     - 1150
     - [15:0] deadline in cycles from the last syndrome beat to the last correction beat
   * - 0x24
     - ``QUEUE_SHARE``
     - RW
     - 256
     - [15:0] cycles kept free for a queued syndrome, stored as at least 64
   * - 0x28
     - ``ITER_FIRST``
     - RW
     - 20
     - [7:0] iteration cap of the first leg, stored as at least 1
   * - 0x2C
     - ``ITER_NEXT``
     - RW
     - 10
     - [7:0] iteration cap of every later leg, stored as at least 1
   * - 0x30
     - ``LEGS``
     - RW
     - 1
     - [3:0] number of legs, stored clamped to 1..8 (always 1 in the minimal build)
   * - 0x34
     - ``SOLUTIONS``
     - RW
     - 1
     - [3:0] converged candidates that end a decode, stored clamped to 1..8
   * - 0x38
     - ``ALPHA``
     - RW
     - 12
     - [4:0] normalization numerator, α = ALPHA/16, stored as at most 16
   * - 0x3C
     - ``TAG_STATUS``
     - RO
     - 0
     - tag errors of the last rejected syndrome: [0] BEAT_COUNT, [1] TUSER_CHANGE,
       [2] SLOT_INVALID
   * - 0x40
     - ``CNT_SYNDROMES``
     - RO
     - 0
     - syndrome packets whose last beat was accepted, rejected ones included
   * - 0x44
     - ``CNT_CORRECTIONS``
     - RO
     - 0
     - status beats accepted
   * - 0x48
     - ``CNT_CONVERGED``
     - RO
     - 0
     - status beats accepted with CONVERGED set
   * - 0x4C
     - ``CNT_REJECTED``
     - RO
     - 0
     - status beats accepted with REJECTED set
   * - 0x50
     - ``CNT_SEQ_GAP``
     - RO
     - 0
     - syndromes flagged with a sequence gap, counted at their last beat
   * - 0x54
     - ``CNT_LATE``
     - RO
     - 0
     - status beats accepted at an age above their BUDGET
   * - 0x58
     - ``CNT_EXPORT_SKIP``
     - RO
     - 0
     - decodes whose export was skipped
   * - 0x5C
     - ``CNT_SWAP_REFUSED``
     - RO
     - 0
     - refused swap requests
   * - 0x60
     - ``CNT_CUTOFF``
     - RO
     - 0
     - decodes stopped by the deadline
   * - 0x64
     - ``CNT_ITERATIONS``
     - RO
     - 0
     - sum of the ITERATIONS fields of all finished decodes

``CAPABILITY`` reads 0x0C184083 in the default build and 0x0C184010 in the minimal build.

A read returns the value its register holds in the cycle its address is accepted. A write that
takes effect in that cycle, or a counter increment in that cycle, is seen only by later reads.

Flags and counters change in the cycle of their event, as listed below, so the first read that
sees the change is one whose address is accepted in the cycle after it. The cycles are those
of the Timing section.

.. list-table::
   :header-rows: 1

   * - registers
     - cycle of the change
   * - ``CNT_SYNDROMES``, ``CNT_SEQ_GAP``, ``ERROR.TAG``, ``ERROR.SEQ_GAP``, ``TAG_STATUS``
     - ``a``, the last syndrome beat is accepted
   * - ``CNT_CORRECTIONS``, ``CNT_CONVERGED``, ``CNT_REJECTED``, ``CNT_LATE``, ``ERROR.LATE``
     - the status beat is accepted
   * - ``CNT_EXPORT_SKIP``, ``ERROR.EXPORT_SKIP``
     - ``h``, the result is handed to the egress
   * - ``CNT_CUTOFF``, ``CNT_ITERATIONS``
     - ``e + 7``, with ``e`` the last issue of the decode's last check-node pass (``a_1 − 1`` of
       the opening pass for a decode cut off before it)
   * - ``CNT_SWAP_REFUSED``, ``ERROR.SWAP_REFUSED``
     - the ``CONTROL`` write takes effect
   * - ``SLOT_CODES``, ``STATUS.LOADING`` and the slot valid bits
     - the loaded code becomes final
   * - ``LOAD_RESULT``, ``ERROR.TABLE``
     - the cycle after the loaded code becomes final

Counters are 32 bits and saturate at 0xFFFFFFFF. ``CLEAR_COUNTERS`` wins over an increment in
the same cycle, and that increment is lost.

A write to ``BUDGET``, ``QUEUE_SHARE``, ``ITER_FIRST``, ``ITER_NEXT``, ``LEGS``, ``SOLUTIONS``
or ``ALPHA`` is merged with its byte strobes, and the result is stored with the clamping given
above and read back as stored. Such a write never affects a syndrome whose last beat was
accepted before the write took effect: each syndrome captures all seven settings in the cycle
its last beat is accepted and its decode uses only that copy. A write and a last beat in the
same cycle: the syndrome captures the old value.

A register write takes effect in the cycle its ``B`` response becomes valid. The write address
and write data channels may be presented in either order. Write-1-to-clear of an ``ERROR`` bit
in the cycle that bit is set again leaves the bit set.


Syndrome stream
---------------

A syndrome is a packet of 12 beats. Beat ``r`` carries block row ``r``: bit ``i`` of ``tdata`` is
the syndrome bit of check ``r·Z + i``. ``tuser[15:0]`` is the sequence number and ``tuser[16]`` the
slot (0 = X, 1 = Z). ``tlast`` marks the last beat. The sequence number and slot of a packet are
those of its first beat.

The syndrome is bound, in the cycle its last beat is accepted, to the bank active in that cycle
and to the slot from its first beat's ``tuser``. A swap written in the same cycle takes effect
after the binding. The syndrome keeps this bank through its decode.

A packet is rejected when any of the following holds. All that apply are recorded.

.. list-table::
   :header-rows: 1

   * - error
     - condition
   * - BEAT_COUNT
     - ``tlast`` comes on a beat other than the twelfth
   * - TUSER_CHANGE
     - ``tuser`` of a later beat differs from the first beat's
   * - SLOT_INVALID
     - the slot is not valid in the bound bank

A packet longer than 12 beats is accepted up to its ``tlast``. A rejected packet still gets
exactly one correction, all zero, with CONVERGED clear and REJECTED set, zero legs, zero
iterations and zero weight. It is not decoded and it does not count as a syndrome that needs
decoding in the deadline rule.

A syndrome whose sequence number is not the previous packet's plus one (modulo 2^16) has
SEQ_GAP set in its status beat and is decoded normally. The first packet after reset is never
flagged. Every packet, rejected or not, sets the previous sequence number and can be flagged,
so a rejected packet's status beat may carry SEQ_GAP as well.

A syndrome is all zero when no bit of a block row below ``MB`` in a lane below ``Z`` of its bound
slot is set. Its correction is zero with CONVERGED set, zero legs, zero iterations and zero
weight, and it has no export. Rejection takes precedence over all zero.

The ingress holds one complete syndrome. ``s_syn_tready`` is high except while a complete
syndrome waits for its decode to start and while in reset. A syndrome waits from the cycle after
its last beat is accepted up to and including its decode start ``d0``, and ``STATUS.QUEUED`` is
set in those cycles. ``s_syn_tready`` is high again from cycle ``d0 + 1``.

The age of a syndrome in cycle ``x`` is ``x − a``, where ``a`` is the cycle its last beat was
accepted. Ages saturate at 65535 and never wrap.


Correction stream
-----------------

Each syndrome yields exactly one correction, in the order the syndromes' last beats were
accepted. A correction is 25 beats. Beat ``c`` (0 to 23) carries block column ``c``: bit ``j`` of
``tdata`` is the hard decision of qubit ``c·Z + j``, so a set bit means an error on that qubit.
Beat 24 is the status beat. ``tuser[15:0]`` is the sequence number on every beat and ``tuser[16]``
is set on the status beat only, which also carries ``tlast``.

.. list-table:: Status beat
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [15:0]
     - SEQ
     - sequence number of the syndrome
   * - [16]
     - SLOT
     - slot from ``tuser``
   * - [17]
     - BANK
     - table bank the syndrome was bound to
   * - [18]
     - CONVERGED
     - the correction satisfies every check of the syndrome
   * - [19]
     - REJECTED
     - a tag error, the correction is zero
   * - [20]
     - SEQ_GAP
     - the sequence number did not follow the previous one
   * - [21]
     - LATE
     - the status beat was first offered at an age above BUDGET
   * - [22]
     - EXPORT_SKIPPED
     - the export buffer was busy, this decode sent no export
   * - [23]
     - 
     - zero
   * - [27:24]
     - LEGS
     - legs that produced at least one candidate
   * - [35:28]
     - ITERATIONS
     - iterations run, saturating at 255
   * - [46:36]
     - CYCLES
     - age when the status beat was first offered, saturating at 2047
   * - [63:47]
     - WEIGHT
     - W of the returned correction, two's complement, saturating to -65536..65535

LATE and CYCLES are sampled in the cycle the status beat is first offered and held until it is
accepted. ``CNT_LATE`` and ``ERROR.LATE`` instead use the age at which the status beat is accepted.
BUDGET here is the syndrome's captured copy.

The correction of a result handed to the egress in cycle ``h`` offers its first beat in cycle
``h + 1`` and one beat per accepted beat after that. The egress takes the next result in the cycle
its current status beat is accepted, or in any cycle in which it holds no correction, so
corrections follow each other with no idle cycle when ``m_cor_tready`` stays high.


Posterior export stream
-----------------------

In the default build every decoded syndrome sends its final posteriors ``M``, 216 beats in
natural column order. Column ``c`` is sent as 9 beats. The 576-bit column word holds lane ``j`` at
bits ``[9j+8:9j]`` as a 9-bit two's complement value, and beat ``b`` of the column carries bits
``[64b+63:64b]``. Lanes at or above ``Z`` and columns at or above ``NB`` are zero. ``tuser`` is the
sequence number on every beat and ``tlast`` marks beat 215.

The final ``M`` is the posterior of the last hard decision checked by the decode, or ``M(0) = Λ``
for a decode cut off before its opening pass. All-zero and rejected syndromes send no export.

The export buffer is copied in cycle ``e + 8`` of a decode that stops at ``e`` (see Timing). If any
beat of the previous export has not been accepted before cycle ``e + 7``, the copy is skipped, the
decode's status beat has EXPORT_SKIPPED set and ``CNT_EXPORT_SKIP`` counts it. Otherwise the
first export beat is offered in cycle ``e + 16`` and every later beat in the cycle after the
previous one is accepted. The export never delays a decode or a
correction. In the minimal build ``m_post_tvalid`` stays low and EXPORT_SKIPPED is 0.


Configuration image
-------------------

The configuration stream carries one slot image per packet, 989 beats of 64 bits. The image is
written into the inactive bank, into the slot named in its header.

.. list-table::
   :header-rows: 1

   * - beats
     - content
   * - 0
     - header
   * - 1 to 3
     - column map
   * - 4 to 27
     - ordering, 96 entries
   * - 28 to 219
     - priors Λ, 1,536 bytes
   * - 220 to 987
     - memory strengths, 8 legs of 96 beats
   * - 988
     - trailer with CRC-32

.. list-table:: Header (beat 0)
   :header-rows: 1

   * - bits
     - field
     - legal values
   * - [15:0]
     - MAGIC
     - 0xCB50
   * - [16]
     - SLOT
     - 0 or 1
   * - [23:17]
     - Z
     - 1 to 64
   * - [27:24]
     - MB
     - 1 to 12
   * - [32:28]
     - NB
     - 1 to 24
   * - [39:33]
     - NNZ
     - 1 to 96
   * - [43:40]
     - BEATS
     - 1 to 12
   * - [63:44]
     - 
     - zero

Column map. Beat ``1 + q`` holds columns ``8q`` to ``8q + 7``, column ``8q + k`` in byte ``k``: bits
[2:0] are its column bank and bits [4:3] its word within the bank (0 to 2). Bits [7:5] and the
entries of columns at or above ``NB`` are ignored.

Ordering. Entry ``n`` (0 to 95) sits in beat ``4 + n/4``, bits ``[16(n mod 4)+15 : 16(n mod 4)]``,
with [5:0] the shift ``s``, [10:6] the block column ``c``, [14:11] the block row ``r`` and [15] PAD.
A PAD entry carries no block and its other bits are ignored. Entry ``n`` belongs to ordering
beat ``n/8``. Only the first BEATS ordering beats are used.

Priors. Qubit ``q = 64c + j`` (c < 24, j < 64) sits in beat ``28 + q/8``, byte ``q mod 8``, as an
8-bit two's complement value. Only ``c < NB`` and ``j < Z`` are used.

Strengths. Leg ``l`` (0 to 7), qubit ``q = 64c + j`` sits in beat ``220 + 96l + q/16``, bits
``[4(q mod 16)+3 : 4(q mod 16)]``. In the minimal build these beats are covered by the CRC and
otherwise dropped.

Trailer. Bits [31:0] hold the CRC-32 and bits [63:32] must be zero. The CRC is the IEEE 802.3
CRC-32 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) over the
bytes of beats 0 to 987, each beat taken least significant byte first. It equals
``zlib.crc32`` of those 7,904 bytes.

Table checks
~~~~~~~~~~~~

The loader checks every image while it arrives. A slot becomes valid only if every check
passes. The code kept for the slot, shown in ``SLOT_CODES`` and ``LOAD_RESULT``, is the smallest
failing code, or 0.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - failing condition
   * - 0
     - OK
     - every check passed
   * - 1
     - FRAME
     - ``tlast`` on a beat other than 988, or MAGIC wrong
   * - 3
     - RANGE
     - a header field outside its legal values, nonzero reserved header or trailer bits, a word
       above 2 for a column below NB, or a non-PAD entry with ``r ≥ MB``, ``c ≥ NB`` or
       ``s ≥ Z``, or a non-PAD entry in an ordering beat at or above BEATS
   * - 4
     - COLMAP
     - two columns below NB with the same bank and word
   * - 5
     - DUPLICATE
     - two non-PAD entries with the same ``(r, c)``
   * - 6
     - COUNT
     - the number of non-PAD entries differs from NNZ
   * - 7
     - COL_WEIGHT
     - a block column with more than six entries
   * - 8
     - ORDER_ROWS
     - an ordering beat with entries of more than two block rows
   * - 9
     - ORDER_BANK
     - an ordering beat with more than two entries whose columns share a column bank
   * - 10
     - CRC
     - the trailer's CRC differs from the computed one
   * - 14
     - LOADING
     - a load of this slot is in progress
   * - 15
     - EMPTY
     - never loaded since reset

The target slot is bit 16 of beat 0, also when the image fails FRAME. A load ends at the first
beat with ``tlast``. When FRAME fails because ``tlast`` came early, the
checks that need the missing beats are not evaluated and the code is FRAME. Beats after beat 988
up to ``tlast`` are accepted and dropped. The slot's code is LOADING and its valid bit is clear
from the first beat of the load until the code is final, at most 8 cycles after ``tlast``.
A block column with no blocks and a block row with no blocks are legal.


Ordering and schedule
---------------------

Both passes of an iteration walk the ordering beat by beat. Every block is processed in the
datapath slot of its column's bank. In ordering beat ``j``, for each bank the first entry in entry
order is issued in the beat's first cycle and the second, if any, in a second cycle. A beat with
two entries of one bank is a conflict beat and costs ``c_j = 2`` cycles, any other beat (also an
all-PAD beat) costs ``c_j = 1``. PAD entries issue nothing.

A block row may appear in several beats. Its pieces are merged in the order they are issued.


Arithmetic
----------

Widths: priors Λ are 8-bit signed, messages 6-bit signed, posteriors ``M``, totals ``T`` and
blended priors ``μ`` 9-bit signed, strengths ``g`` 4-bit unsigned. ``sat6`` clips to -31..31 and
``sat9`` to -255..255. ``>>>`` is an arithmetic right shift, which rounds toward minus infinity.
``hd(x) = 1`` when ``x < 0``.

Decode start. For every qubit ``M(0) = μ(1) = T(1) = Λ``, every stored c2v counts as zero and
``hd(0) = hd(Λ)``.

Check-node pass ``t`` (``t ≥ 1``) checks ``hd(t−1)`` and prepares c2v for iteration ``t``. For every
edge ``e`` of block ``(r, c, s)`` connecting check ``i`` and qubit ``v``:

* ``v2c(e) = sat6(T(t)[v] − c2v(t−1)[e])``, where ``c2v(t−1)[e]`` counts as zero in the opening
  pass of a leg;
* sign bit ``σ(e) = hd(v2c(e))`` and magnitude ``|v2c(e)|``, 0 to 31.

For each check ``i`` of each block row below MB that has at least one block, over its edges:

* ``min1`` is the least magnitude, ``min2`` the least magnitude among the other edges (31 for a
  check with one edge), ``idx`` the block column of an edge with magnitude ``min1``;
* ``parity = s_i ⊕ (XOR of σ(e))``, where ``s_i`` is the syndrome bit;
* ``m1 = (ALPHA·min1) >> 4`` and ``m2 = (ALPHA·min2) >> 4``;
* the check is unsatisfied by ``hd(t−1)`` when ``s_i ⊕ (XOR of hd(t−1)[v])`` is 1.

When several edges share the least magnitude, ``min1 = min2`` and the choice of ``idx`` has no
effect. A check of a block row below MB without blocks is unsatisfied when its syndrome bit is
set. ``U(t−1)`` is the number of unsatisfied checks. ``hd(t−1)`` is converged when ``U(t−1) = 0``.

Variable-node pass ``t`` forms, for every edge,
``c2v(t)[e] = (parity ⊕ σ(e)) ? −mag : +mag`` with ``mag = (c == idx) ? m2 : m1``, and for every
qubit ``v`` of block column ``c`` the column sum ``Σ(t)[v]``, the exact sum of ``c2v(t)`` over the
edges of ``v`` (0 for a qubit without edges). Then, with ``g`` the strength of ``v`` for the
finalize's leg:

* ``M(t) = sat9(μ(t) + Σ(t))`` and ``hd(t) = hd(M(t))``;
* ``μ(t+1) = sat9(Λ + (((g − 4)·(M(t) − Λ)) >>> 4))``;
* ``T(t+1) = sat9(μ(t+1) + Σ(t))``, or ``T(t+1) = μ(t+1)`` at a leg switch (below).

In the minimal build ``μ`` stays ``Λ``. Qubits of block columns without blocks keep
``M = μ = T = Λ``.

The weight of ``hd(t)`` is ``W(t) = Σ hd(t)[v]·Λ[v]`` over every qubit ``v`` with ``c < NB`` and
``j < Z``, signed and exact.


Decode flow
-----------

Decode start. A syndrome at the head of the queue starts its decode in cycle
``d0 = max(a + 1, h_prev + 1)``, where ``h_prev`` is the cycle the previous result was handed to
the egress (none after reset or when the decoder was idle). An all-zero or rejected syndrome is
not decoded. Its result is handed to the egress in cycle ``h = max(d0 + 1, egress free)``.

Any other syndrome runs the opening check-node pass (``t = 1``, checking ``hd(0)``) and then
iterations. Iteration ``t`` is variable-node pass ``t`` followed by check-node pass ``t + 1``, which
checks ``hd(t)``.

Candidates. Every hard decision checked by a check-node pass is a candidate, except in the pass
after a restart (below). The candidates of a decode form a sequence in the order they are
checked. The selector keeps one: a converged candidate beats any unconverged one, converged
candidates are compared by the least ``W``, unconverged ones by the least ``U``, and a tie goes
to the earlier candidate.

Legs. Legs are numbered from 0. Leg ``l`` uses strength vector ``l``. Leg 0 is capped at
``ITER_FIRST`` iterations and every later leg at ``ITER_NEXT``. An iteration belongs to the leg
whose strengths its variable-node pass uses for ``μ(t)``, and ``hd(0)`` is a candidate of leg 0. A
leg ends after the check of its last iteration at its cap, or when a candidate of the leg is
converged. No variable-node pass follows the check of the last iteration of the last leg.

* Switch at a cap. When iteration ``t`` is the cap of leg ``l`` and ``l + 1 < LEGS``, its
  finalize uses the strengths of leg ``l + 1`` and ``T(t+1) = μ(t+1)``. Check-node pass ``t + 1``
  treats every stored c2v as zero and serves both as the check of ``hd(t)`` (a candidate of leg
  ``l``) and as the opening pass of leg ``l + 1``. This costs no extra cycle. If that candidate
  is converged, the decode stops when SOLUTIONS is reached and otherwise goes on with leg
  ``l + 1``, with no restart.
* Restart after convergence. When a candidate of leg ``l`` (other than at its cap) is
  converged, fewer than SOLUTIONS converged candidates have been found, ``l + 1 < LEGS`` and the
  deadline allows a restart, the variable-node pass in flight is dropped. The restart sets, for
  every qubit, ``M`` to the converged candidate's ``M``,
  ``μ = T = sat9(Λ + (((g′ − 4)·(M − Λ)) >>> 4))`` with ``g′`` of leg ``l + 1``, counts every c2v
  as zero, and runs one check-node pass that yields no candidate. It counts as one iteration
  in ITERATIONS but not against the cap of leg ``l + 1``, whose cap counts its variable-node
  passes.

Stop. The decode stops after a check when:

* SOLUTIONS converged candidates have been found;
* a converged candidate was found and no restart follows (last leg, or the deadline);
* the check ended the cap of the last leg;
* the deadline denies the next iteration.

Results. The correction is the selected candidate, with CONVERGED set if it is converged and
WEIGHT its ``W``. Check-node passes are numbered from 1 (the opening pass) and every later
check-node pass, restart passes included, takes the next number, so pass ``t`` checks ``hd(t−1)``
and the variable-node pass that follows it produces ``hd(t)``. ITERATIONS is the number of the
last check-node pass run, less one. LEGS is
the number of legs with at least one candidate. A decode cut off before its opening pass
returns ``hd(0)`` with CONVERGED clear, ``W(0)``, zero legs and zero iterations.


Timing
------

The model predicts the exact cycle of every pass. Constants:

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``L_CN``
     - 5
     - a row's last piece issued in cycle ``x`` lets a variable-node beat that reads it issue in
       cycle ``x + 5``
   * - ``L_VN``
     - 5
     - the last variable-node issue in cycle ``x`` lets the next check-node pass issue in cycle
       ``x + 5``
   * - ``L_CHK``
     - 7
     - the check of a pass whose last issue is in cycle ``e`` is known in cycle ``e + 7``
   * - ``D_INIT``
     - 10
     - the opening pass issues its first beat in cycle ``d0 + 10``
   * - ``D_RESTART``
     - 10
     - a restart decided in cycle ``e + 7`` issues its check-node pass from ``e + 17``
   * - ``D_FIN``
     - 16
     - a decode that stops at ``e`` hands its result to the egress in cycle ``e + 16`` at the
       earliest
   * - ``ITER_WORST``
     - 56
     - worst-case length of an iteration or restart
   * - ``OPEN_WORST``
     - 24
     - worst-case length of an opening pass
   * - ``RESERVE``
     - 64
     - deadline reserve

Check-node pass. Its beats issue back to back from its first cycle ``a_1``: beat ``j`` starts in
cycle ``a_j = a_1 + Σ_{i<j} c_i`` and occupies ``c_j`` cycles. The pass's last issue cycle is
``e = a_1 + S − 1`` with ``S = Σ c_j``. For each block row ``r`` let ``last_r`` be the cycle its last
piece issues and ``ready_r = last_r + L_CN``.

Variable-node pass. Beat ``j`` starts in cycle ``v_j``, with
``v_1 = max(e + 1, ready of the rows of beat 1)`` and
``v_j = max(v_{j−1} + c_{j−1}, ready of the rows of beat j)``. An all-PAD beat has no rows. The
pass's last issue cycle is ``f = v_B + c_B − 1``. The next check-node pass starts in cycle
``a_1' = f + L_VN``.

Opening pass. ``a_1 = d0 + D_INIT``. After a restart decided at ``e + 7`` the restart's pass starts
in ``a_1 = e + 17``. The initialization sweep of the variable state runs in cycles ``d0 + 1`` to
``d0 + 3`` and a restart's sweep in ``e + 8`` to ``e + 10``. No slot command issues in those
cycles.

A stop is decided in cycle ``e + 7`` of the check that ends the decode, or in the cycle the
deadline denies an iteration. The variable-node pass in flight is then dropped and has no
effect. The result is handed to the egress in cycle ``h = max(e + D_FIN, egress free)``, where
``e`` is the last issue of the last check-node pass run (``e = a_1 − 1`` of the opening pass for a
decode cut off before it). The next decode can start from ``h + 1``.

The worst case of an iteration follows from these rules: with 12 beats all in conflict,
``S = 24``, and from ``v_1`` to the last issue of the next check-node pass at most
``24 + 4 + 4 + 24 = 56`` cycles pass.


Deadline
--------

Each decode has a cut-off age ``C = BUDGET − RESERVE`` (0 if BUDGET is below RESERVE), from its
own captured BUDGET. A queued syndrome that needs decoding (not all zero, not rejected) with age
``q`` and captured settings ``BUDGET_q`` and ``QUEUE_SHARE_q`` limits the decode in flight to
``C_q = BUDGET_q − RESERVE − QUEUE_SHARE_q`` of its own age.

The controller decides in these cycles, with the decode's age ``x`` and, if such a syndrome is
queued in that cycle, its age ``q``. For a decision in cycle ``y`` a syndrome counts as queued
when its last beat was accepted in cycle ``y − 2`` or earlier and its decode has not started by
``y``. A syndrome accepted in ``y − 1`` is first seen by the next decision.

.. list-table::
   :header-rows: 1

   * - step
     - decided in cycle
     - allowed when
   * - opening pass
     - ``a_1``
     - ``x + 24 ≤ C`` and ``q + 24 ≤ C_q``
   * - iteration ``t``
     - ``v_1`` of variable-node pass ``t``
     - ``x + 56 ≤ C`` and ``q + 56 ≤ C_q``
   * - restart
     - ``e + 7``
     - ``x + 56 ≤ C`` and ``q + 56 ≤ C_q``

A denied step stops the decode, which counts in ``CNT_CUTOFF``, also when the check that
follows the denial is converged. An iteration is decided at
``v_1`` before the check of the previous pass is known, and a convergence found at ``e + 7``
stops the decode all the same. A step that was allowed is never cut short.

RESERVE covers what follows the last issue ``e``: the check and the winner copy
(``D_FIN = 16``), the decode's own 25 beats, and the 25 beats of one correction queued behind
it, which may have arrived as early as one cycle after this syndrome. With ``m_cor_tready`` held
high the last correction beat therefore leaves at most BUDGET cycles after the last syndrome
beat for every BUDGET of at least 74, provided the syndrome did not capture a lower BUDGET than
the syndrome ahead of it. The figure 74 comes from a decode cut off before its opening pass,
which ends its issue at ``d0 + 9`` whatever its ``C``, so a one-beat packet accepted in
``d0 + 1`` behind it leaves at age 74. A step decided before a syndrome is queued is not
shortened for it, so a syndrome that needs decoding and captured a lower BUDGET than the
syndrome ahead keeps the bound only for a BUDGET of at least 123 (a last beat accepted in cycle
``y − 1``, before an iteration decided in ``y``, gives 1 + 55 + 16 + 1 + 9 + 16 + 25 = 123
cycles). An all-zero or rejected syndrome does not limit the decode ahead of it, so with a lower
BUDGET it leaves within the larger of 74 and the BUDGET of the syndrome ahead. Below these
figures the last beat leaves within the figure instead, and a BUDGET below RESERVE gives
``C = 0``. For example, an all-zero syndrome that finds the decoder idle starts at
``d0 = a + 1``, is handed over at ``a + 2`` and has its last correction beat accepted at age 27.
With the default settings a decoder that is idle when the syndrome arrives runs at least 18
iterations of 56 cycles before the cut-off.


Bank swap and loading
---------------------

A write of ``CONTROL.SWAP`` is refused when a load is in progress, when the first beat of a load
is accepted in the same cycle, or when the inactive bank has no valid slot. A refused swap sets
``ERROR.SWAP_REFUSED`` and counts in ``CNT_SWAP_REFUSED``. An accepted swap makes the inactive
bank active from the next cycle.

A load is in progress from the cycle its first beat is accepted up to and including the cycle
its code becomes final, so a swap written in that cycle is refused.
``s_cfg_tready`` is low while the inactive bank is referenced by the queued syndrome or the
decode in flight (HOLD_OFF), for up to 8 cycles after a ``tlast`` while the checks finish, and
in reset. It is high otherwise. A syndrome refers to its bank from the cycle after its last beat
is accepted up to and including the cycle ``h`` in which its result is handed to the egress.
``STATUS.HOLD_OFF`` is set in every cycle in which the inactive bank is referred to.
Results never read a table after their handoff, so a slot can be reloaded while its last
correction and export are still leaving. ``s_cfg_tready`` rises in the cycle after the handoff
that ends the last reference. A configuration image whose first beat waits at the held-off port
loads into the bank that is inactive in the cycle that beat is accepted. A queued all-zero or
rejected syndrome refers to its bank like any other until its correction is handed over.

The checks of an image end within 8 cycles of its ``tlast``, and a swap written before they end
is refused, so a host that needs its swap accepted waits until ``STATUS.LOADING`` reads 0.


Reset
-----

While ``rst_n`` is low no port accepts a transfer: every ready and valid output is low. Reset
clears every register to its reset value, marks all four slots invalid (code EMPTY), makes bank
0 active, drops the queued syndrome, the decode in flight, the correction and the export being
sent, and clears the previous sequence number. RAM contents are not relied on. In the first
cycle after ``rst_n`` rises, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_syn_tready`` and ``s_cfg_tready`` are high.

One cycle of ``rst_n`` low is a full reset. ``irq`` is low from the second cycle of reset on. An
AXI4-Lite transfer that reset cuts (a waiting ``B`` or ``R`` response, or a write of which only
the address or only the data was taken) is dropped with no effect, and no response for it
appears after reset. A syndrome or configuration packet cut by reset is forgotten, so the next
beat after reset starts a new packet.


Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a setting written in the cycle of a last syndrome beat
     - the syndrome captures the old value
   * - a setting written while a decode runs
     - the decode keeps its captured copy
   * - a counter read in the cycle it increments
     - the read returns the old value
   * - ``CLEAR_COUNTERS`` and an increment in one cycle
     - the counter is 0
   * - a swap written in the cycle of a last syndrome beat
     - the syndrome binds to the old bank
   * - a swap written in the cycle a load's first beat is accepted
     - the swap is refused
   * - a swap written during a load
     - the swap is refused
   * - a swap written in the cycle a load's code becomes final
     - the swap is refused
   * - a swap while a syndrome is queued or decoding
     - accepted if the inactive bank has a valid slot, the queued syndrome keeps its bank
   * - ``ERROR`` write-1-to-clear in the cycle the bit is set
     - the bit stays set
   * - an AXI4-Lite read and write of one register in one cycle
     - the read returns the value before the write
