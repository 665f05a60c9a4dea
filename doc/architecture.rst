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
   s_cfg ───► cbp_bank_mgr ── tables (2 banks x 2 slots) ──┐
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
   * - bank manager
     - ``cbp_bank_mgr``
     - configuration loader, table checks, CRC, schedule precompute, bank swap and hold-off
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
     - c2v formed from min1/min2/idx and signs
   * - k + 2
     - rotation into check alignment
     - c2v handed to the message store, rotation back
   * - k + 3
     - CN array merges the row pieces
     - c2v written, column sum updated
   * - k + 4
     - merge completes, row ready seen by the controller
     - finalize of a column's last block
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

.. list-table::
   :header-rows: 1

   * - store
     - unit
     - size
     - implementation
   * - priors and strengths
     - bank manager
     - per bank, slot and column bank: 3 x 512 bits of priors, 24 x 256 bits of strengths
     - RAM wrappers for strengths, flops for priors
   * - schedule
     - bank manager
     - per bank and slot: up to 12 precomputed beats
     - RAM wrapper
   * - c2v messages
     - message store
     - 8 banks x 18 words x 384 bits
     - single-port RAM wrappers
   * - edge signs
     - CN array
     - 8 x 18 x 64 bits
     - flops
   * - row states
     - CN array
     - 12 x 64 x 16 bits
     - flops, two merge ports
   * - variable state
     - VN array
     - per bank 3 columns of T, μ, two M copies and Σ
     - flops
   * - solutions
     - selector and egress
     - three 1,536-bit buffers
     - flops
   * - export buffer
     - egress
     - 8 banks x 3 words x 576 bits
     - flops

Build options
-------------

``RELAY = 0`` removes the blend multipliers, the strength RAMs and the leg logic, and
``POSTERIOR_EXPORT = 0`` removes the export buffer. The ports stay the same.
