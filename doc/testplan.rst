calamander-bp test plan
=======================

We verify calamander-bp at the top level against the bit-exact model, and the three hardest
datapath units (the rotator, the check-node array and the variable-node array) in testbenches
of their own. Every top-level case in ``dv/tests/cases/`` runs on the builds that its definition
lists. A directed case runs on both builds unless it tests a feature that the minimal build
leaves out, and a soak case runs on one build (see Soak runs). The testbench checks every
correction, status beat, export beat, pass start and finalized hard decision against the files
the model writes for it
(``dv/tb/README.rst``). This page lists the features of the interface specification, the cover
points that show each feature was exercised, and the tests that hit them.

Cover points
------------

The cover points live in ``dv/tb/tb_cover.sv``, which ``dv/tb/tb_cover_bind.sv`` binds into
``cbp_top`` in every top-level run. Single events are ``cover property`` statements named
``cover_*``, and value lists are covergroup bins named ``<coverpoint>.<bin>``. Most points look
at the ports. Where the ports cannot tell events apart (a stop reason, a selector decision, a
refused swap) the point reads the unit that decides it.

``make coverage`` runs the whole suite once with Verilator coverage on, merges the data of
every run and fails when a cover point is never hit, when a cover point is missing from this
page or when this page names a ``cover_*`` point that does not exist. The runs that hit each
point are written to ``build/cov/cover_runs.txt``, and the test column below was taken from
it.

Line and branch coverage
------------------------

Line and branch coverage is measured on the shipped RTL, ``rtl/`` without the bound checkers
in ``rtl/chk/``, and merged over every top-level case and unit testbench of both builds. A
line counts as hit when a statement block that contains it ran. A branch is one arm of an
``if``, an ``else`` (written or not) or a ``case`` item. The target is 90 % of lines and 90 %
of branches for every unit folder of ``rtl/`` and for the whole design.

Code that only the other build elaborates has no coverage points in a build that leaves it
out, so the merge of both builds needs no exclusion for it. Code that cannot be reached in
the build that runs it is listed in ``dv/cov/exclusions.txt`` with its reason. An
exclusion whose code is hit, or that matches nothing, fails the run.

Assertion antecedents
---------------------

An assertion of the form ``A |-> B`` or ``A |=> B`` checks nothing in a run where ``A`` never
holds. Every such assertion of the bound checkers in ``rtl/chk/`` therefore has a ``cover
property`` on its antecedent next to it, named after the assertion with ``_armed`` added (for
example ``a_tvalid_held_armed`` in ``cbp_bank_mgr_chk``). The cover uses the same clock and
``disable iff`` as its assertion. An assertion inside a generate loop gets its cover in a loop
of the same shape, and Verilator merges the copies, so the cover counts as hit when any row,
slot or word hits it. The two sweep assertions of ``cbp_vn_array_chk`` keep their implication
in a named property and have covers as well. The other assertions have no antecedent and hold
in every cycle out of reset.

``make coverage`` reports these covers per checker, apart from the test plan's cover points
and over the same runs, including the unit testbenches that bind ``cbp_cn_array_chk``,
``cbp_vn_array_chk`` and ``cbp_vn_bank_chk``. It writes the runs that hit each antecedent to
``build/cov/antecedent_runs.txt``. The run fails when an assertion with an implication has no
cover, when a cover's clock, ``disable iff`` or expression differs from its assertion's
antecedent, when an antecedent is never hit and is not listed below, or when a listed one is
hit. The joined testbench of the front end binds these checkers as well, but their covers
count only on the decoder's own runs.

Antecedents never hit
~~~~~~~~~~~~~~~~~~~~~

An antecedent that no legal stimulus can reach goes into this section as a table row with
the assertion, written as ``<checker>.<assertion>`` in double back quotes, in the first column
and the reason in the second. The report reads the rows from here and fails on a name in this
section without a row and a reason. The list is empty.

The last ``make coverage`` hit all 160 antecedents of the 186 assertions in ``rtl/chk/`` over
133 runs (74 default cases, 56 minimal cases and the three unit testbenches), so no row is
needed.

The host of the other cases waits for each response before its next request and takes every
write response at once. The register port drops ``awready`` and ``wready`` while ``bvalid``
is held and ``arready`` while ``rvalid`` is held, so ``register_overlap`` holds back the first
response and offers the second request under it, for the antecedents of ``a_awvalid_held``,
``a_wvalid_held``, ``a_arvalid_held`` and ``a_bvalid_held`` in ``cbp_csr_chk``.

Features, cover points and tests
--------------------------------

Register port
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - every register written and read, reset values, clamping of the settings, read-only
       registers ignoring writes, ``CONTROL`` reading 0
     - ``write_register.id``, ``write_register.capability``, ``write_register.control``,
       ``write_register.status``, ``write_register.error``, ``write_register.irq_enable``,
       ``write_register.load_result``, ``write_register.slot_codes``,
       ``write_register.budget``, ``write_register.queue_share``,
       ``write_register.iter_first``, ``write_register.iter_next``, ``write_register.legs``,
       ``write_register.solutions``, ``write_register.alpha``,
       ``write_register.tag_status``, ``write_register.cnt_syndromes``,
       ``write_register.cnt_corrections``, ``write_register.cnt_converged``,
       ``write_register.cnt_rejected``, ``write_register.cnt_seq_gap``,
       ``write_register.cnt_late``, ``write_register.cnt_export_skip``,
       ``write_register.cnt_swap_refused``, ``write_register.cnt_cutoff``,
       ``write_register.cnt_iterations``, and the same bins for reads:
       ``read_register.id``, ``read_register.capability``, ``read_register.control``,
       ``read_register.status``, ``read_register.error``, ``read_register.irq_enable``,
       ``read_register.load_result``, ``read_register.slot_codes``, ``read_register.budget``,
       ``read_register.queue_share``, ``read_register.iter_first``,
       ``read_register.iter_next``, ``read_register.legs``, ``read_register.solutions``,
       ``read_register.alpha``, ``read_register.tag_status``, ``read_register.cnt_syndromes``,
       ``read_register.cnt_corrections``, ``read_register.cnt_converged``,
       ``read_register.cnt_rejected``, ``read_register.cnt_seq_gap``,
       ``read_register.cnt_late``, ``read_register.cnt_export_skip``,
       ``read_register.cnt_swap_refused``, ``read_register.cnt_cutoff``,
       ``read_register.cnt_iterations``
     - ``registers``; the reads of settings and counters also in every case
   * - ``ITER_NEXT`` written as 0 is stored as 1, so every later leg runs one iteration
       (four legs with ``ITER_FIRST`` = 3 stop after 6 iterations)
     - none, the clamp is in the line figures of ``cbp_csr``
     - ``iter_next_zero``
   * - unlisted and unaligned offsets get ``SLVERR`` and read data 0
     - ``cover_write_unlisted``, ``cover_read_unlisted``, ``cover_unaligned_offset``
     - ``registers``
   * - ``ERROR`` write-1-to-clear, ``CLEAR_COUNTERS``, ``CNT_SWAP_REFUSED``
     - ``cover_swap_refused_no_slot``
     - ``registers``, ``table_checks``
   * - ``ERROR.TAG`` cleared in the cycle of the last beat of a rejected packet (a wrong beat
       count, and a slot that is not valid), and ``ERROR.SEQ_GAP`` cleared in the cycle of the
       first beat of a packet with a gap. Each flag is set no earlier than that cycle, so it
       must stay set
     - ``cover_tag_beat_count``, ``cover_tag_slot_invalid``, ``cover_seq_gap``
     - ``error_clear_at_set``
   * - the cycle in which ``CNT_SYNDROMES``, ``CNT_CUTOFF``, ``CNT_CORRECTIONS``,
       ``CNT_REJECTED`` and ``CNT_LATE`` change, each read in the cycle of its event and, in a
       batch with the same timing, in the cycle after it, ``ERROR.TAG`` and ``ERROR.LATE``
       still clear in the cycle of their event, and ``STATUS.BUSY`` read on both sides of its
       first and last cycle
     - ``read_register.status``, ``read_register.cnt_cutoff``
     - ``deadline_behind_cut``
   * - a second write or read offered in the cycle after the first one's handshakes, with the
       first response held back by ``bready`` or ``rready`` for one and for three cycles. The
       response must stay valid and the second request waits for it
     - the antecedents of ``a_awvalid_held``, ``a_wvalid_held``, ``a_arvalid_held`` and
       ``a_bvalid_held`` in ``cbp_csr_chk``
     - ``register_overlap``

Syndrome stream
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - tag errors, each recorded in ``TAG_STATUS``
     - ``cover_tag_beat_count``, ``cover_tag_tuser_change``, ``cover_tag_slot_invalid``
     - ``tag_errors``, ``queued_allzero``, ``deadline_cutoff``
   * - a rejected packet yields one zero correction with REJECTED
     - ``cover_stop_rejected``
     - ``tag_errors``, ``queued_allzero``
   * - sequence gap flagged and counted, decoded normally
     - ``cover_seq_gap``
     - ``tag_errors``
   * - all-zero syndrome, junk in idle lanes and rows ignored
     - ``cover_stop_all_zero``
     - ``all_zero``, ``back_to_back``, ``deadline_cutoff``
   * - sequence numbers wrapping from 0xFFFF to 0 without SEQ_GAP, a jump of half the range
       flagged, every tag error recorded on one packet, rejection winning over all zero
     - ``cover_seq_gap``, ``cover_tag_beat_count``, ``cover_tag_tuser_change``,
       ``cover_tag_slot_invalid``
     - ``seq_wrap_tags``
   * - one queued syndrome, ``s_syn_tready`` low while it waits
     - ``cover_syndrome_backpressure``
     - ``back_to_back``, ``deadline_all_stall``, ``tracker_stall``
   * - ``STATUS.QUEUED`` and BUSY read in single cycles around a last beat and a decode start:
       with the decoder idle (``d0 = a + 1``), with the previous handoff one cycle before, in
       or one cycle after the last beat, behind a decode in flight, and for all-zero syndromes
     - ``read_register.status``
     - ``status_queued_start``

Correction stream
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - backpressure from the tracker, corrections in order
     - ``cover_correction_backpressure``
     - ``random_max_backpressure``, ``tracker_stall``, ``long_stall``
   * - LATE and ``CNT_LATE`` under a long stall, ages saturating
     - ``cover_status_late``
     - ``long_stall``
   * - LEGS field from 1 to 8
     - ``legs_used.one``, ``legs_used.two``, ``legs_used.three``, ``legs_used.four``,
       ``legs_used.five``, ``legs_used.six``, ``legs_used.seven``, ``legs_used.eight``
     - ``legs_count`` (every value), ``solutions_legs``, ``restart_at_cutoff``

Posterior export
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - backpressure on the export stream
     - ``cover_export_backpressure``
     - ``export_backpressure``
   * - export skipped while the buffer is busy, EXPORT_SKIPPED and ``CNT_EXPORT_SKIP``
     - ``cover_export_skipped``
     - ``export_backpressure``, ``registers``

Configuration image and table checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - a load that passes every check
     - ``load_result.ok``
     - every case
   * - each failing check, smallest code kept, slot left invalid
     - ``load_result.frame``, ``load_result.range``, ``load_result.colmap``,
       ``load_result.duplicate``, ``load_result.count``, ``load_result.col_weight``,
       ``load_result.order_rows``, ``load_result.order_bank``, ``load_result.crc``
     - ``table_checks``

Ordering and schedule
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - ordering beats with no conflict and with one stall cycle
     - ``cover_beat_no_stall``, ``cover_beat_one_stall``
     - every decoding case; ``deadline_all_stall`` and ``deadline_cutoff`` stall every beat
   * - a variable-node beat waiting for its rows to be ready
     - ``cover_row_ready_wait``
     - ``short_orderings``, ``unit/cn_array``
   * - every rotation amount for every Z
     - none at the top level, the unit testbench checks all of them
     - ``unit/rotator``, ``odd_z``

Arithmetic
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - c2v messages saturated at both ends (``ALPHA`` = 16)
     - ``cover_c2v_plus_31``, ``cover_c2v_minus_31``
     - ``trapping_set``
   * - posteriors saturated at both ends
     - ``cover_posterior_plus_255``, ``cover_posterior_minus_255``
     - ``trapping_set``
   * - ``M``, ``μ``, ``T``, hard decisions and ``W`` of the variable-node array on random codes,
       priors, strengths and c2v, with leg switches and restarts, and ``M`` saturated
     - none at the top level, the unit testbench counts saturated finalizes and fails without
       one
     - ``unit/vn_array``

Decode flow and selection
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - stop when SOLUTIONS converged candidates are found
     - ``cover_stop_converged``
     - every decoding case
   * - stop at the cap of the last leg
     - ``cover_stop_leg_cap``
     - ``minimal_iter1``, ``solutions_legs``, ``back_to_back``
   * - leg switch at a cap, the check of the old leg doubling as the opening pass
     - ``cover_leg_switch_at_cap``
     - ``solutions_legs``, ``settings_during_decode``
   * - restart after convergence
     - ``cover_restart_after_convergence``
     - ``solutions_legs``, ``stop_then_queued``, ``restart_at_cutoff``
   * - a variable-node pass dropped by a decode start, a restart or a stop while its sums and
       finalizes are in flight, with a sum or finalize in the cycle before the epoch change, in
       that cycle and in the two cycles after it
     - none at the top level, the unit testbench counts every case and fails when one is
       missing
     - ``unit/vn_array``
   * - selection by the least weight, by the fewest unsatisfied checks, and a tie going to
       the earlier candidate
     - ``cover_select_by_weight``, ``cover_select_by_unsat``, ``cover_select_tie``
     - ``select_weight`` (weight); most decoding cases (unsatisfied count and ties)
   * - a converged leg that is the last leg while fewer than SOLUTIONS candidates have
       converged
     - none, the branch is in the line and branch figures of ``cbp_iter_ctrl``
     - ``small_budget``, every minimal case with SOLUTIONS above 1

Deadline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - cut-off before the opening pass, returning ``hd(0)``, also with BUDGET below RESERVE
     - ``cover_stop_cut_before_open``
     - ``long_stall``, ``small_budget``
   * - cut-off at an iteration decision inside a leg
     - ``cover_stop_cut_iteration``
     - ``deadline_cutoff``, ``deadline_all_stall``, ``queued_allzero``
   * - restart denied by the deadline
     - ``cover_stop_cut_restart``
     - ``restart_at_cutoff``
   * - a syndrome that needs decoding accepted in the cycle before a restart decision, with a
       ``C_q`` (36, then -20) that would deny the restart if it counted: the restart is allowed
       and the next iteration is denied
     - ``cover_restart_after_convergence``, ``cover_stop_cut_iteration``
     - ``queue_seen_next_restart``
   * - a one-beat packet accepted in ``d0 + 1`` behind a decode cut off before its opening
       pass, with BUDGET 64 and 73 for both: its correction leaves at age 74, which the bound
       checker allows because BUDGET is below 74
     - ``cover_stop_cut_before_open``
     - ``deadline_behind_cut``
   * - a lower BUDGET behind a higher one (580, then 76) on the maximum code with every ordering
       beat in conflict: a decoded syndrome queued during the opening pass of the decode ahead
       (age 84), one accepted in the cycle before an iteration decision (age 119), and a
       rejected packet behind a decode that runs to its own cut-off (age 531)
     - ``cover_stop_cut_before_open``, ``cover_stop_cut_iteration``
     - ``deadline_lower_budget``

Bank swap
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - swap accepted
     - ``cover_swap_accepted``
     - every case (the swap after the load)
   * - swap refused during a load, in the cycle of a first configuration beat, and with no
       valid slot in the inactive bank
     - ``cover_swap_refused_loading``, ``cover_swap_refused_first_beat``,
       ``cover_swap_refused_no_slot``
     - ``swap_during_load``, ``swap_first_cfg_beat``, and ``registers`` and
       ``swap_refused_flag`` (no valid slot)
   * - swap while a syndrome is queued, and in the cycle of a last syndrome beat
     - ``cover_swap_with_queued_syndrome``, ``cover_swap_at_last_beat``
     - ``swap_queued``, ``swap_hold_off``, ``swap_last_beat``, ``swap_last_beat_queued``
   * - configuration stream held off by a queued all-zero or rejected syndrome alone (a wrong
       beat count, and a slot that is not valid in its bank). The decode in flight is on the
       active bank after a second swap, and the image's first beat must wait until the queued
       syndrome's correction is handed to the egress, which waits for the correction ahead of
       it
     - ``cover_swap_with_queued_syndrome``
     - ``swap_hold_off_zero``, ``swap_hold_off_rejected``
   * - an image offered in the cycle after the ``tlast`` of another, taken within 9 cycles of
       that ``tlast`` while the first image's checks finish, and both slots decoding after the
       swap
     - ``load_result.ok``
     - ``swap_load_back_to_back``

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - feature
     - cover points
     - tests
   * - reset in every state of the controller
     - ``reset_in_state.idle``, ``reset_in_state.direct``, ``reset_in_state.run``,
       ``reset_in_state.open_cut``, ``reset_in_state.done``
     - ``reset_idle`` (idle), ``reset_mid_correction`` (direct), ``reset_sweep`` (run, done),
       ``reset_open_cut`` (open_cut)
   * - an access in the first cycle after reset on every port that takes requests
     - ``cover_first_cycle_aw``, ``cover_first_cycle_w``, ``cover_first_cycle_ar``,
       ``cover_first_cycle_syn``, ``cover_first_cycle_cfg``
     - every ``reset_*`` case that takes an access after its resets (``reset_idle``,
       ``reset_mid_packet``, ``reset_mid_load``, ``reset_sweep`` and others)
   * - a bank swap write whose response would come in the first reset cycle (and one cycle
       before or after it), with the first beat of an image offered in that cycle. The swap,
       its refusal and the load are all lost, so every register reads its reset value and the
       access after the reset loads into bank 1
     - ``cover_first_cycle_cfg``
     - ``reset_swap_write``
   * - a syndrome packet carried across a reset by the readout controller, cut at a middle
       beat, at its last beat, past twelve beats and while held off. The rest is a packet of
       its own with one rejected correction, and it sets the previous sequence number
     - ``cover_first_cycle_syn``, ``cover_tag_beat_count``, ``cover_tag_slot_invalid``
     - ``reset_carry_packet``
   * - an image carried across a reset, cut after its header, in the ordering and before its
       trailer. The rest loads as an image of its own and fails FRAME in the slot named by bit
       16 of its first beat
     - ``cover_first_cycle_cfg``, ``load_result.frame``
     - ``reset_carry_image``
   * - a reset while an image waits at the configuration port held off after a swap, with its
       first beat on the bus through the reset (one and three reset cycles), then an access on
       every port in the first cycle after it. No beat of the waiting image gets in, and the
       access loads its own image
     - ``cover_first_cycle_cfg``
     - ``reset_load_held``

Soak runs
---------

Each directed case aims at one feature. The soak cases (``soak_*``) instead run a long random
session from a fixed seed, so that features meet in ways no directed case planned. A definition
gives only the seed, the mode and a few knobs, and ``dv/model/soak_cases.py`` draws everything
else from the seed: the code of each bank and slot, table variants, settings, syndromes, host
commands and resets. A case is therefore fixed by its definition file, and we commit no
separate seed files.

Every bank and slot keeps one code for the whole run, because the testbench checks ``He = s``
against one code file per bank and slot. The codes come from ``gb_max``, ``irregular``,
``gb_small``, ``lp_z17``, ``gb_z63``, ``gb_three_beat`` and ``one_row``. Each load draws a new
table of that code with its own priors, leg strengths, column map and ordering (spread or with a
conflict in every beat), and some loads carry a bad CRC.

A batch of traffic sends 3 to 12 syndromes to both slots. They mix random errors at 0.4 % to
2 %, heavy errors that do not converge, all-zero syndromes with and without junk in the idle
lanes, packets of 1, 6, 11, 13 or 20 beats, packets whose ``tuser`` changes, and skipped
sequence numbers. The gaps between packets range from none to 900 cycles. Before a batch a few
settings are written, some of them outside the stored range (``ITER_NEXT`` = 0, ``LEGS`` = 15,
``SOLUTIONS`` = 12, ``ALPHA`` = 31, ``QUEUE_SHARE`` = 0), and ``IRQ_ENABLE`` gets a random
value. After the batch the host reads every counter, ``ERROR``, ``TAG_STATUS`` and the settings,
checks ``irq`` against ``ERROR & IRQ_ENABLE``, and now and then clears some ``ERROR`` bits or all
counters. Between batches it may load a table into the inactive bank and swap, or ask for a swap
that must be refused.

The two modes differ in what the model can time exactly.

.. list-table::
   :header-rows: 1
   :widths: 14 30 36 20

   * - mode
     - sinks
     - host commands during traffic
     - resets
   * - ``exact``
     - ``m_cor_tready`` high, or low in one window of every batch (``cor_stall``), and the
       export sink ready in ``post_ready`` percent of cycles
     - settings writes (``BUDGET`` included), swaps at a set cycle or in the cycle of a chosen
       syndrome beat, loads into the inactive bank that wait out its hold-off, ``STATUS``
       reads; most are aimed at a last beat, a decode start, a stop or a handoff
     - in a ``reset_rate`` share of the batches, at a random cycle or at a phase of a decode
       (the phases of ``reset_sweep``)
   * - ``backpressure``
     - both sinks ready in ``cor_ready`` and ``post_ready`` percent of cycles
     - in some batches the active table of one slot is loaded into the inactive bank and a swap
       follows, with every syndrome of the batch on that slot, so both bindings decode alike
     - after a batch, in a ``reset_rate`` share of them

In the ``exact`` mode every status field, decode start, pass start, hard decision and export is
compared with the model. A draw that the model cannot time exactly (a last beat inside the
window of a register write, a swap whose outcome depends on the register port's response time, an
export that may end on either side of a reset) is thrown away and drawn again from the same
random stream. In the ``backpressure`` mode ``BUDGET`` stays at 65535 so that no deadline
decision depends on timing. CYCLES and LATE are then checked against the age the testbench
measures, EXPORT_SKIPPED is left open and an export is expected exactly when its status beat
has EXPORT_SKIPPED clear, and the BANK bit is left open in a batch with a swap.

.. list-table:: Definition keys
   :header-rows: 1

   * - key
     - meaning
   * - ``host``
     - ``soak``
   * - ``seed``
     - seed of the whole run and of the testbench's backpressure
   * - ``mode``
     - ``exact`` or ``backpressure``
   * - ``batches``
     - number of batches, 6 unless given
   * - ``cor_ready``, ``post_ready``
     - percent of cycles with ``m_cor_tready`` or ``m_post_tready`` high, or ``always``
   * - ``cor_stall``
     - first traffic cycle and length of the ``m_cor_tready`` window of every batch
       (``exact`` only)
   * - ``reset_rate``
     - share of batches that end in a reset, 0.3 in ``exact`` and 0.2 in ``backpressure``
   * - ``codes``
     - optional subset of the code list above

.. list-table:: Soak cases
   :header-rows: 1
   :widths: 24 42 14 20

   * - case
     - mode and knobs
     - build
     - result
   * - ``soak_export_101``
     - ``exact``, 10 batches, exports ready in 40 % of cycles
     - default
     - pass
   * - ``soak_stall_100``
     - ``exact``, 24 batches, ``m_cor_tready`` low in traffic cycles 300 to 999, exports ready
       in 60 % of cycles
     - default
     - pass
   * - ``soak_stall_102``
     - as ``soak_stall_100``
     - minimal
     - pass
   * - ``soak_reset_200``
     - ``exact``, 24 batches, exports ready in 35 % of cycles, a reset in half the batches
     - default
     - pass
   * - ``soak_reset_212``
     - as ``soak_reset_200``
     - minimal
     - pass
   * - ``soak_reset_208``
     - ``exact``, 12 batches, exports ready in 35 % of cycles, a reset in half the batches
     - default
     - pass
   * - ``soak_long_stall_201``
     - ``exact``, 24 batches, ``m_cor_tready`` low in traffic cycles 100 to 1,599
     - default
     - pass
   * - ``soak_exact_203``
     - ``exact``, 24 batches, both sinks always ready
     - minimal
     - pass
   * - ``soak_backpressure_100``
     - ``backpressure``, 12 batches, ``m_cor_tready`` in 25 % and ``m_post_tready`` in 15 % of
       cycles
     - default
     - pass
   * - ``soak_backpressure_202``
     - ``backpressure``, 10 batches, ``m_cor_tready`` in 10 % and ``m_post_tready`` in 50 % of
       cycles
     - minimal
     - pass
   * - ``queue_seen_next_decision``
     - the reduction of the ``soak_export_101`` failure, a standard definition
     - both
     - pass

Each soak case runs on one build. In an instrumented run of the whole suite on both builds,
with every soak case on both, no line, branch or cover point was hit by a soak run alone, so
the coverage of either build does not depend on them. We therefore keep each seed on the build
where it found its fault (``soak_export_101`` and ``soak_reset_208`` on the default build) and
spread the others so that the default build, which adds the relay legs and the export, gets
the export-heavy runs and the minimal build gets four. The results above are from runs on
both builds, before the split.

Each case runs in at most two minutes on one core. In the instrumented run of both builds
(``make coverage``, the Verilator ``cpu`` line in ``build/cov/tb/logs``) the longest were ``soak_stall_102`` on
the minimal build (81 s) and ``soak_long_stall_201`` on the default build (69 s), and only
``reset_sweep_relay`` (107 s) took longer. The testbench's wait at the end of
a batch scans every expected line in every cycle, so a run slows down as it grows, and the
backpressure cases, which spend most of their cycles in that wait, are kept to 10 and 12
batches. At 24 batches ``soak_backpressure_202`` took 200 s on the default build.

Before choosing these we ran about 150 other soak runs: seeds 10 to 21 and 100 to 105 on both
builds, seeds 200 to 225 on one build each, and seeds 300 to 329 and 400 to 419 on a default
build compiled without the bound checkers, so that a checker stop could not hide a later
disagreement. All of the runs without the checkers passed. We kept every seed
whose failure was new and one passing seed of each variant. A kept seed that found a fault of
the model or of the generator passes now, and ``soak_reset_212`` draws a different stimulus
from the one that failed, because the generator has changed since.

What the soak runs found
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - found by
     - finding
     - state
   * - ``soak_export_101``, ``soak_reset_208``, ``queue_seen_next_decision``
     - The bound checker assertion ``iteration_within_deadline`` (``cbp_iter_ctrl_chk``) fires
       when the last beat of a syndrome that needs decoding is accepted in cycle ``y − 1`` and
       the iteration decision of the decode in flight falls in cycle ``y``. The specification
       says that this syndrome is first seen by the next decision, so the iteration is allowed.
       The model allows it, and a default build without the checkers matches the model in
       every pass start, hard decision, correction and status beat of all three cases, so the
       checker is wrong, not the controller.
     - fixed in the checker, which counts a queued syndrome from the cycle after its last
       beat
   * - ``soak_stall_100``, ``soak_stall_102``
     - The swap model (``dv/model/banks.py``) ended the bank reference of an all-zero or
       rejected syndrome at ``d0 + 1``. The specification keeps it until the correction is
       handed over, which comes later when the egress is still busy with earlier corrections.
       The model then expected ``HOLD_OFF`` clear in a ``STATUS`` read and the first beat of a
       held-off image 11 cycles early. The design follows the specification.
     - fixed in the swap model, which ends every reference at its handoff
   * - ``soak_exact_203``
     - The swap model shows ``STATUS.QUEUED`` only for a syndrome that waits past ``a + 1``.
       The ingress holds every syndrome until its decode start ``d0`` and drops
       ``s_syn_tready`` until then, also when ``d0 = a + 1``, so ``QUEUED`` is set in that
       cycle too. The design sets it, and a ``STATUS`` read next to such a decode start
       failed.
     - fixed in the swap model, which counts that cycle, and checked cycle by cycle by
       ``status_queued_start``
   * - ``soak_reset_212``
     - A first syndrome beat parked for a swap write was also held off by a full ingress, so
       the write response came before the port was ready. This is a limit of the testbench's
       parked beats, not of the design.
     - fixed in the soak generator, which draws such a batch again

Running
-------

CI runs ``make COVERAGE=1 lint test elab coverage formal mutants`` with as many jobs as the
machine has cores. The table shows what runs where.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - check
     - target
     - builds and runs
   * - format and lint
     - ``make lint``
     - Verible on ``rtl/``, Verilator ``-Wall`` and slang on the default and minimal builds and
       on a 2-lane default build
   * - model tests
     - ``make test``
     - ``pytest dv/model``, once
   * - unit testbenches
     - ``make test``
     - ``rotator``, ``cn_array`` and ``vn_array``, once, instrumented. The first two are
       compiled at ``-O0`` because their builds take far longer than their runs
   * - directed cases
     - ``make test``
     - the builds of each definition, instrumented: both builds, or the default build alone
       for a case whose feature the minimal build leaves out
   * - soak cases
     - ``make test``
     - one build each, as listed under Soak runs, instrumented
   * - coverage
     - ``make coverage``
     - the report over the data of the instrumented ``make test`` run, both builds merged
   * - elaboration
     - ``make elab``
     - Yosys on the default and minimal builds
   * - proofs
     - ``make formal``
     - the four proofs of ``doc/formal.rst``, two at a time in ``.ci/run``
   * - mutants
     - ``make mutants``
     - every row of ``dv/mutants/table.tsv`` on the default build (unit rows on their unit
       testbench). A row whose case passed in ``make test`` on the same sources uses that
       pass as its reference (``dv/mutants/README.rst``)

With ``COVERAGE=1``, ``make test`` runs the suite from the instrumented builds and ``make
coverage`` only runs ``dv/cov/report.py`` on that data. Without it, ``make coverage`` runs
``dv/run_tests.py --coverage`` on both builds and the window front end's runner with
``--coverage``, each with ``COVERAGE_JOBS`` parallel jobs (``JOBS`` by default), and then the
report. The report gives the decoder's figures first and the front end's apart from them
(``doc/window_testplan.rst``). The instrumented run gives the same verdicts as ``make test``.
``make coverage-report`` repeats the report on the data of the last run, and
``python3 dv/run_tests.py --coverage --cases <name>`` repeats selected cases into that data
as long as the testbench binaries are unchanged (a rebuilt binary drops the old data of its
build). The report is written to ``build/cov/report.txt``, the lines and branches that were
never hit to ``build/cov/uncovered.txt`` and sources annotated with hit counts to
``build/cov/annotated``.

A run that ends in an error writes no coverage data. The report fails when any data file is
missing, except for a run listed in ``dv/known_failures.txt``, which it names.

Gaps
----

The counters of the register file saturate at 0xFFFFFFFF (``cbp_csr``, the saturating arm of
every counter). No simulation reaches 2^32 events, so these two lines and one branch stay
uncovered and are left in the figures rather than excluded.
