calamander-bp formal proofs
===========================

The control units of the decoder are proved with SymbiYosys on the full-size package constants.
Each proof wraps the units in a small harness in ``dv/formal`` that drives the datapath outputs
(check results, row-ready bits, posteriors, weights) and the tables from free inputs and keeps
its own shadow state, for example a queue of the sequence numbers still owed a correction. No
reduced-size build is needed, because the datapath is not in any proof. ``make formal`` runs
every proof, writes ``build/formal/<proof>.log`` and fails on a failed, undecided or timed-out
proof. The four proofs take about four minutes on one core. Every proof is also written as a concurrent assertion in a bound checker, so the
top-level tests check it in simulation (see the last section).

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 12 30 22 36

   * - proof
     - units
     - engine and depth
     - property
   * - ``order``
     - ``cbp_ingress``, ``cbp_iter_ctrl`` with ``cbp_deadline`` and ``cbp_sched_fetch``,
       ``cbp_relay_sel``, ``cbp_egress``
     - k-induction, depth 12 (smtbmc, yices), unbounded
     - every accepted syndrome packet, rejected and all-zero ones included, gets exactly one
       correction of 25 beats, in acceptance order, whose ``tuser`` on every beat and whose
       status beat carry its own sequence number; no correction without a syndrome
   * - ``cutoff``
     - ``cbp_deadline``
     - k-induction, depth 6 (smtbmc, bitwuzla), unbounded
     - an opening pass allowed for cycle ``y`` satisfies ``x + 24 ≤ C``, an iteration
       ``x + 56 ≤ C`` and a restart decided in ``y`` ``x + 56 ≤ C``, and the same against
       ``C_q`` for a syndrome queued since ``y − 2`` or earlier
   * - ``steps``
     - ``cbp_iter_ctrl`` with ``cbp_sched_fetch``
     - bounded, depth 64 from reset (abc bmc3)
     - every step starts only when its deadline decision allowed it, and every command of a
       step is issued within its worst case from that decision (24 cycles for an opening pass,
       56 for an iteration or a restart)
   * - ``bank``
     - ``cbp_cfg_loader`` with ``cbp_sched_builder``, ``cbp_bank_mgr`` joined to it by
       ``cbp_load_if``, and the units of ``order``
     - k-induction, depth 8 (smtbmc, yices), unbounded
     - no table write, slot commit or load start touches a bank that a queued or decoding
       syndrome is bound to, every write goes to the inactive bank, and the active bank never
       changes from the first beat of a load until its code is final. A RAM write counts
       against the bank in the top bit of its address and a slot commit against the load bank,
       and the top bit of every write address equals the load bank

The ``steps`` proof is bounded because the step length is a timing argument over up to 56
cycles, which neither pdr nor k-induction closed within the time ``make formal`` may take. A
decode starts at cycle 1 at the earliest and its opening pass at cycle 11, so 64 cycles cover
the opening pass, the open cut-off, and at least the first 25 cycles of the first iteration for
every ordering. A short ordering (a few beats without conflicts) runs several iterations and a
restart within the bound, but a twelve-beat ordering with every beat in conflict does not
finish its first iteration within it. We expect later steps to behave like the first ones,
because the sequencer returns to the same state at every pass start and only the pass, leg and
convergence counts differ, which the proof leaves free anyway. That is an argument and not part
of the proof, and the simulation assertions cover the later steps in every top-level test.

Together ``cutoff`` and ``steps`` give the deadline cut-off. A step that starts in cycle ``y``
issues its last command by ``y + 23`` (opening pass) or ``y + 55`` (iteration, restart), at an
age of at most ``C − 1``, whatever the check results, so also for a decode that never
converges. The tail after the last command is fixed by the specification (check at ``e + 7``,
handoff at ``e + 16`` at the earliest, 25 beats), and ``RESERVE`` covers it and the correction
queued behind. This last composition is not proved formally. The end-to-end bound is the
``correction_within_budget`` assertion of ``cbp_top_chk``, checked in every top-level test whose
correction stream is never stalled.

Assumptions
-----------

All proofs start from reset, and ``rst_n`` is otherwise free, so a reset can come in the middle
of a decode. The harnesses assume what the neighbouring units guarantee:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assumption
     - proofs and reason
   * - settings as the register file stores them (``ITER_FIRST``, ``ITER_NEXT`` at least 1,
       ``LEGS`` and ``SOLUTIONS`` 1 to 8, ``QUEUE_SHARE`` at least 64, ``ALPHA`` at most 16)
     - all; ``cbp_csr`` clamps every write
   * - a valid slot has a legal header (``Z``, ``MB``, ``NB``, ``NNZ`` and ``BEATS`` in range)
     - ``order``, ``steps``; the loader marks a slot valid only after the table checks
   * - ``tuser[15:1]`` is zero
     - ``order``; the units copy the sequence number and never branch on it, so two values are
       enough to expose a lost, repeated or reordered correction. Bit-level transport of the
       field is checked in simulation against the model.
   * - one code and one ordering in every slot, constant over the run; every row of a used
       ordering beat is below ``MB`` and has a last piece in the pass
     - ``steps``; the loader's ORDER checks and the schedule builder guarantee this. Only the
       control fields of the schedule descriptors are modelled.
   * - a check result arrives ``L_CHK`` cycles after the last command of a check-node pass,
       with that pass's epoch, and any unsatisfied count
     - ``steps``; the timing is the check-node array's, asserted in ``cbp_cn_array_chk``
   * - the row-ready bits of the array are all set, so the controller's own scoreboard decides
       when a variable-node beat may issue
     - ``steps``; ``vn_no_idle_wait`` in ``cbp_iter_ctrl_chk`` checks in simulation that the
       array never holds a beat beyond the scoreboard
   * - the queued syndrome enters at age 1 and then keeps its settings and ages by one per
       cycle until it is taken; a decode may start at any age
     - ``cutoff``, ``steps``; this is the ingress behaviour, and a free start age lets the proof
       reach the cut-off within a few steps
   * - the result handoff comes only after the controller has stopped
     - ``steps``; the selector hands over ``D_FIN`` cycles after the stop
   * - ``cutoff`` asserts nothing in the first three cycles of a decode
     - the controller makes no decision there (its opening pass is decided ``D_INIT − 1``
       cycles after the start), and the remaining cycles are still being formed

Signals that carry no control are cut into free inputs with ``cutpoint``, which can only add
behaviour: the syndrome buffer, the solution buffers, the held correction words, the table
RAMs, the slot codes of finished loads, and the schedule descriptors in ``order`` and ``bank``.
To keep the state small, ``order`` also frees the ages, the weights, the deadline decisions and
the pass, leg and convergence counts, so decodes of any length and any cut-off are covered.
``steps`` frees the deadline decisions (they are the subject of ``cutoff``) and the pass, leg and
convergence counts, so the controller may choose between stop, restart and the next step in any
way the other conditions allow.

Both builds share these units. The proofs use the default build (``RELAY = 1``,
``POSTERIOR_EXPORT = 1``). The minimal build fixes ``LEGS`` at 1 and reports the export buffer
as never free, which the free settings and free export state already cover, but it is not run
separately.

Helper invariants
-----------------

The k-induction proofs carry helper assertions that tie the shadow state to the registers of
the units: where each outstanding syndrome sits (egress, then selector and controller, then
ingress), which sequence number and bank each holds, the controller and selector states that go
together, and the loader state against the wrapper's view of the configuration stream. They are
proved along with the properties, so they add no assumption.

What is not proved
------------------

* The datapath: the check-node, variable-node and message-store arithmetic and their timing,
  which the bit-exact model checks in every top-level test.
* The end-to-end latency composition described above, and the correction stream under
  backpressure, where the bound does not apply.
* Liveness. A syndrome whose correction never leaves under permanent backpressure is outside
  any safety proof; with ``m_cor_tready`` high the simulation assertion covers it.
* A correction still leaving after its handoff does not refer to a table bank, because the
  egress has no table port and results are copied in natural column order. This is structural
  and not a proof obligation.
* The AXI4-Lite register file beyond the settings and the swap request, which are free inputs.

Simulation assertions
---------------------

.. list-table::
   :header-rows: 1
   :widths: 12 34 54

   * - proof
     - checker
     - assertions
   * - ``order``
     - ``cbp_top_chk``
     - ``correction_has_syndrome``, ``correction_sequence``, ``status_sequence``,
       ``status_is_25th``, ``outstanding_bounded``
   * - ``cutoff``, ``steps``
     - ``cbp_iter_ctrl_chk``
     - ``open_within_deadline``, ``iteration_within_deadline``, ``restart_within_deadline``,
       ``command_before_cutoff``
   * - end to end
     - ``cbp_top_chk``
     - ``correction_within_budget`` (while ``m_cor_tready`` has been high since reset)
   * - ``bank``
     - ``cbp_top_chk``
     - ``no_write_to_bound_bank``, ``no_load_start_on_bound_bank``,
       ``writes_to_inactive_bank``, ``no_swap_during_load`` (writes counted against banks as in
       the proof)
