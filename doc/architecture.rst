calamander-bp microarchitecture
===============================

calamander-bp decodes one CSS syndrome at a time with flooding normalized min-sum. The datapath
is eight slots wide and every slot handles one 64-lane circulant block per cycle, so one cycle
moves 512 edge messages. A code of 96 blocks needs 12 beats for a check-node pass and 12 beats
for a variable-node pass. Everything runs on one clock with one synchronous reset.

This page is for a new colleague. The exact behaviour at the ports, the arithmetic and the
timing formulas are in ``interface.rst``, and we do not repeat them here.

Units
-----

.. code-block:: text

   s_axil ──► cbp_csr ◄──────────────── event pulses from every unit
                 │ settings, swap
   s_cfg ───► cbp_cfg_loader ─► cbp_bank_mgr ── tables ────┐
                                                            │ schedule, priors, strengths
   s_syn ───► cbp_ingress ──► cbp_iter_ctrl ── slot commands ─┬──────────────┬────────────┐
                 (queue)         │                         ▼              ▼            ▼
                                 │              cbp_vn_array ─T,hd─► cbp_msg_store ─v2c─► cbp_cn_array
                                 │                    ▲   ◄──c2v (variable)─┘   ◄──c2v (check)─┘
                                 │                    │ posteriors, W                 │ row ready, U
                                 ▼                    │                               │
                           cbp_relay_sel ◄────────────┴───────────────────────────────┘
                                 │ result, export copy
                                 ▼
                             cbp_egress ──► m_cor, m_post

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
     - state
   * - register file
     - ``cbp_csr``
     - AXI4-Lite slave, settings, counters, error flags, interrupt
     - registers and counters
   * - configuration loader
     - ``cbp_cfg_loader``
     - configuration stream, table checks, CRC, schedule precompute, table writes into the
       inactive bank
     - staged image state, check flags
   * - bank manager
     - ``cbp_bank_mgr``
     - table RAMs, slot state, bank swap and hold-off, table reads for the decode
     - code tables of both banks
   * - ingress
     - ``cbp_ingress``
     - assembles 12 beats, binds bank and settings, tag checks, all-zero detection, age
     - one 768-bit syndrome buffer
   * - message store
     - ``cbp_msg_store``
     - eight c2v banks, v2c forming, rotators in both directions
     - 8 x 18 words x 384 bits
   * - check-node array
     - ``cbp_cn_array``
     - min-sum row reduction, syndrome folding, unsatisfied-check count, c2v forming
     - row states, edge signs, in-flight syndrome
   * - variable-node array
     - ``cbp_vn_array``
     - column sums, finalize with the memory blend, posteriors, hard decisions, weight
     - variable state of 24 columns
   * - controller
     - ``cbp_iter_ctrl``
     - walks the ordering, stalls, row-ready waits, passes, legs, deadline
     - schedule pointers, epoch, ages
   * - selector
     - ``cbp_relay_sel``
     - candidate comparison, winner copy, export copy, handoff
     - two 1,536-bit solution buffers
   * - egress
     - ``cbp_egress``
     - correction and status beats, posterior export
     - correction and export buffers

Units talk through the SystemVerilog interfaces in ``rtl/if``, declared once next to
``cbp_pkg``. ``cbp_top`` instantiates every interface and unit and has flat ports.

Slot commands
-------------

The controller issues one command per cycle. It carries the pass, the epoch, the pass number,
the two block rows of the beat with their first-piece and last-piece flags, and for each of the
eight slots one block: its column, word, shift, message address and whether it is the column's
last block. The loader computes all of this once per image, so the controller only walks a
table of precomputed beats and never searches anything at run time.

Every unit delays the command along its own pipeline, so data and control always arrive
together. The stages are fixed in ``cbp_pkg``. For a command issued in cycle k:

.. list-table::
   :header-rows: 1

   * - cycle
     - check-node pass
     - variable-node pass
   * - k
     - VN array reads T and hd, message store reads c2v
     - CN array reads row state and edge sign
   * - k + 1
     - v2c = sat6(T − c2v)
     - ALPHA scaling, c2v formed from min1, min2, idx and the signs
   * - k + 2
     - rotation into check alignment
     - c2v handed to the message store and rotated back
   * - k + 3
     - CN array reduces the slots of each row tag (first half of the tree)
     - c2v written, column sum updated, M and M − Λ formed
   * - k + 4
     - reduction completes and merges into the row state, row ready
     - blend and the new T written
   * - k + 5
     - a variable-node beat may read the row
     - the next check-node pass may read T

These two five-cycle distances (``L_CN`` and ``L_VN``) are what the 56-cycle worst-case
iteration allows: 24 issue cycles per pass with every beat in conflict, plus 4 idle cycles
after each pass.

Epochs
------

The controller changes the epoch at every decode start, restart and stop. A write whose
command carries an older epoch is dropped in every unit. This is how a variable-node pass that
is still in flight when a check shows convergence leaves no trace, and it is why the posterior
store keeps two copies of ``M``: the pass in flight writes the other copy.

Storage
-------

Every array above 4,096 bits sits behind ``cbp_ram_1p`` or ``cbp_ram_1r1w``. For synthesis the
wrappers map such arrays onto the platform's register-file macros, and smaller ones stay in
flops, except the prior and strength tables, which the bank manager keeps on macros at every
lane count (``syn/README.rst`` has the mapping).

.. list-table::
   :header-rows: 1

   * - store
     - unit
     - size
     - implementation
   * - priors
     - bank manager
     - per column bank: 16 words of 512 bits (two table banks, two slots, three columns)
     - 1R1W wrapper, register-file macros
   * - memory strengths
     - bank manager
     - per column bank: 128 words of 256 bits (two table banks, two slots, eight legs, three
       columns)
     - 1R1W wrapper, register-file macros in two rows
   * - schedule
     - bank manager
     - per table bank: 32 words of one precomputed beat (355 bits)
     - 1R1W wrapper, register-file macros
   * - c2v messages
     - message store
     - 8 banks of 18 words x 384 bits
     - single-port wrapper, register-file macros
   * - edge signs
     - CN array
     - 8 x 18 x 64 bits
     - flops
   * - row states
     - CN array
     - 12 rows x 64 lanes x 17 bits (min1, min2, idx, sign parity, hard-decision parity)
     - flops, two merge ports and two read ports
   * - variable state
     - VN array
     - per bank three columns of T, μ, two copies of M and Σ, 9 bits per lane
     - flops
   * - solutions
     - selector and egress
     - two selector buffers and the egress correction, 1,536 bits each
     - flops
   * - export buffer
     - egress
     - 8 banks x 3 words x 576 bits
     - flops

Table banks
-----------

The code tables exist twice, as two table banks of two slots each. A decode reads the bank its
syndrome is bound to, and the loader writes a new image into the inactive bank, which a swap
then makes active. The configuration loader (``cbp_cfg_loader``) takes the configuration
stream, checks the image, folds it into the CRC and precomputes the schedule. It is placed next
to the bank manager in ``cbp_top`` and talks to it through ``cbp_load_if``.

.. list-table::
   :header-rows: 1

   * - signals
     - driven by
     - meaning
   * - ``active_bank``, ``hold_off``
     - bank manager
     - the active bank, and whether a queued or decoding syndrome is bound to the other one
   * - ``first_accept``, ``first_slot``
     - loader
     - first beat of an image and the slot it names
   * - ``loading``, ``load_bank``, ``load_slot``
     - loader
     - an image is in progress, and the bank and slot it goes to
   * - ``commit``, ``commit_code``, ``staged_code``, ``staged_colmap``
     - loader
     - end of an image, with its check result, code and column map
   * - ``prior_*``, ``str_*``, ``sched_*``
     - loader
     - table writes: enable, column bank (priors and strengths), address and data

Every column bank has one prior RAM and one strength RAM in the bank manager, and each holds
both table banks with the table bank in the top address bit. The loader drives the write ports
with its load bank on top of every write address, and the decode drives the read ports with the
bank of its own context. A load during a decode can therefore read and write one RAM in the
same cycle. The two addresses always lie in different table banks, because the loader only
writes a bank that no queued or decoding syndrome is bound to (the ``bank`` proof in
``formal.rst``). The schedule keeps one RAM per table bank, and the codes and column maps of the
four slots are registers.

Build options
-------------

``RELAY = 0`` removes the blend multipliers, the strength RAMs and the leg logic, and
``POSTERIOR_EXPORT = 0`` removes the export buffer. The ports stay the same.
