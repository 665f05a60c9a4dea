Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and
the plan. Each finding below was worked through as a concrete case and fixed in the plan or in
the specification. The last column names the test or run that covers it. The test names are the case definitions in
``dv/tests/cases/`` and the unit testbenches in ``dv/unit/``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The tracker holds ``tready`` low in the middle of a correction. Decode A finishes with its
       result stuck in the selector, B starts because one selector buffer is free, and B's
       winners overwrite A's result.
     - serious
     - A decode starts only after the previous result has been handed to the egress.
     - ``tracker_stall``
   * - DR-2
     - The export takes 216 beats, but the next decode rewrites ``M`` a few cycles after the
       stop, so A's export carries B's values under A's sequence number.
     - serious
     - ``M`` is copied into an export buffer at the stop. A decode whose export finds the
       buffer busy is skipped, flagged and counted.
     - ``export_backpressure``
   * - DR-3
     - The last leg's final hard decision was never checked, and the tail after the last
       iteration was missing from the reserve, giving a last beat at about 1,175 cycles.
     - serious
     - An iteration is a variable-node pass followed by the check-node pass that checks it.
       RESERVE covers the drain, the winner copy, the handoff and two corrections.
     - ``minimal_iter1``, ``deadline_all_stall`` (bound checked on every correction), and the
       ``cutoff`` and ``steps`` proofs of ``make formal`` (``doc/formal.rst``)
   * - DR-4
     - After a converged leg the restart's check-node pass re-checks the same hard decisions
       and counts them as a second solution.
     - serious
     - The check-node pass after a restart builds row states only and yields no candidate.
     - ``solutions_legs``
   * - DR-5
     - An ordering of one to three beats starts its variable-node pass before the row states
       are written.
     - serious
     - A variable-node beat issues only when its rows are ready, and the wait is part of the
       pass-length formula.
     - ``short_orderings``
   * - DR-6
     - With ``Z = 63`` and ``s = 5`` a plain 64-lane rotator feeds lane 58 from idle lane 63,
       and the return amount ``Z − s`` is ``Z`` when ``s = 0``.
     - serious
     - Every rotator rotates modulo ``Z`` over the low ``Z`` lanes and returns by
       ``(Z − s) mod Z``.
     - ``dv/unit/rotator``, ``odd_z``
   * - DR-7
     - A swap accepted while a syndrome is mid-packet left the inactive bank open to the loader.
       A swap in the cycle of a last beat had no defined bank.
     - serious
     - A swap takes effect in the cycle it is written and is refused during a load. A
       syndrome whose last beat shares that cycle binds to the old bank.
     - ``swap_mid_packet``, ``swap_last_beat``, ``swap_last_beat_queued``, ``swap_queued``,
       ``swap_during_load``, ``swap_hold_off``, ``swap_no_valid_slot``, ``swap_slot_invalid``,
       ``swap_back_and_forth``, ``swap_while_load_waits``
   * - DR-8
     - Rows of weights 24, 24, 24, 8 and eight rows of weight 2 cannot be packed into 12 beats
       with contiguous rows, two rows per beat.
     - serious
     - Rows may be split into pieces in any beats. Row states are flops merged by read, merge
       and write back.
     - ``irregular_code``
   * - DR-9
     - Row-state RAM banks needed a read and a write in one cycle once the variable-node pass
       overlaps the check-node drain, adding up to 5 cycles and breaking the pass-length
       formula.
     - serious
     - Row states are flops with two merge ports and two read ports.
     - every top-level case compares every pass start with the formula
   * - DR-10
     - The egress and the export read the column map after the decode, and a reload of the
       slot rewrote it in the middle of a correction.
     - serious
     - Winners and the export buffer are written in natural column order at copy time.
     - ``swap_reload_export`` (the reloaded slot also gets a new column map),
       ``swap_reload_stalled`` (the correction waits in the egress through the reload),
       ``swap_last_beat``
   * - DR-11
     - A dropped variable-node pass keeps finalizing columns after the next initialization
       sweep and overwrites the fresh totals.
     - serious
     - Slot commands carry an epoch that changes at every decode start, restart and stop, and
       stale writes are suppressed.
     - ``stop_then_queued``, ``solutions_legs``
   * - DR-12
     - A restart after a converged leg was charged as one 56-cycle iteration but also ran a
       variable-node pass, about 70 cycles in all.
     - serious
     - The restart is the drain, one initialization sweep and one check-node pass, at most
       56 cycles from its decision.
     - ``restart_at_cutoff`` (restarts allowed at the limit and denied one cycle over, every
       beat stalled)
   * - DR-13
     - Arrival stamps compared modulo 2^16 make a syndrome that waited behind a stalled
       tracker for 2^15 cycles look fresh.
     - minor
     - Every syndrome carries a saturating age.
     - ``long_stall``
   * - DR-14
     - A queued all-zero or rejected syndrome shortened the decode in flight although it needs
       no decode time.
     - minor
     - The queue share applies only to a queued syndrome that will be decoded.
     - ``queued_allzero``
   * - DR-15
     - The storage table left out the column sums and the export buffer.
     - minor
     - Both added.
     - none needed

Second review
-------------

A second reading of the plan and the requirements found six more cases. Each was settled in the
specification before the affected RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-16
     - A configuration image whose first beat is accepted in the same cycle as a swap write.
       Either the loader targets the bank that just became active, or the hold-off comes one
       beat too late and a decode runs on a half-replaced table.
     - serious
     - A first configuration beat accepted in the swap cycle counts as a load in progress, so
       the swap is refused and flagged.
     - ``swap_first_cfg_beat``
   * - DR-17
     - ALPHA, the iteration caps, LEGS, SOLUTIONS and BUDGET written in the middle of a decode
       have no defined point of effect, so rows of one pass can be scaled differently and a
       cap can be missed.
     - serious
     - Every syndrome captures all decode settings in the cycle of its last beat, together
       with its bank, and keeps that copy until its handoff.
     - ``settings_during_decode``
   * - DR-18
     - A block column without blocks is never finalized, so the second posterior copy keeps
       hard decisions of an earlier decode that used the column.
     - serious
     - The initialization sweep writes ``Λ`` into both posterior copies, and every ``W(t)``
       includes the constant share of such columns.
     - ``empty_column``
   * - DR-19
     - RESERVE took credit for a 12-beat gap before the next syndrome, but a one-beat packet
       can follow at once and still needs its correction, 9 cycles late.
     - serious
     - RESERVE covers both 25-beat corrections in full with the next syndrome arriving one
       cycle later (64 cycles). A decode cut off before its opening pass still ends its issue at
       ``d0 + 9``, so the bound holds from a BUDGET of 74 (interface specification, Deadline).
     - ``deadline_all_stall``, ``deadline_behind_cut`` and a self-test of the model
   * - DR-20
     - The late flag can become true while the status beat already waits under backpressure,
       and AXI4-Stream forbids changing it then.
     - minor
     - LATE and CYCLES are sampled when the status beat is first offered and held. The LATE
       counter uses the age at acceptance.
     - every top-level case checks CYCLES and LATE against the measured age, ``long_stall``
   * - DR-21
     - The posterior export of an all-zero syndrome, which runs no initialization, would carry
       an older decode's posteriors under its sequence number.
     - minor
     - All-zero and rejected syndromes send no export. A decode cut off before its opening pass
       exports ``M(0) = Λ``.
     - ``back_to_back`` (exports checked by sequence number with all-zero syndromes
       interleaved)

Sliding-window front end
------------------------

The front end's plan was reviewed in the same way before its RTL was written. The detector
arithmetic and the boundary update held on a worked phenomenological example (``RB = 1``,
``W = 3``, ``C = 2``), which is now a test of the model. The findings below were fixed in the plan
and are part of ``doc/window_interface.rst``. The tests are the cases in
``dv/window/tests/cases``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - WR-1
     - X and Z windows go out back to back, X never converges and Z is all zero. With one
       correction buffer the engine walks X's table with ``s_cor_tready`` low, Z's correction
       leaves the decoder late, and with TIMEOUT near BUDGET Z is committed as lost.
     - serious
     - Two correction buffers, one per window in flight, so ``s_cor_tready`` stays high.
       TIMEOUT has a floor above the default BUDGET and stops at the correction's first beat.
     - ``joined_wr1`` (the front end behind ``cbp_top``, an X window cut off at the deadline
       with an all-zero Z window behind it, 96-entry tables, ``m_commit`` ready 10% of cycles,
       TIMEOUT at its floor) and ``wr1_two_buffers`` (the same against the decoder model), with
       ``s_cor_tready`` checked in every cycle
   * - WR-2
     - Every decode runs to the deadline and a round arrives every 575 cycles. A step takes
       about 1,320 cycles, so with ``C ≤ 2`` the backlog grows without bound.
     - serious
     - The specification gives the sustained round period as a formula of ``C``, BUDGET and
       the table lengths. ``C ≥ 3`` keeps up at the defaults and a smaller ``C`` stalls the
       readout, counted.
     - ``wr2_rate_c3`` (no stall cycle) and ``wr2_rate_c1`` (stall cycles counted, every
       commit exact)
   * - WR-3
     - The front end is reset alone after beat 6 of a syndrome packet, or twice in a row, or a
       table is rewritten while a window is in flight. The decoder completes an 18-beat packet,
       returns stale corrections whose restarted sequence numbers match new windows, or a
       correction is walked with the new table.
     - serious
     - A correction with the decoder's error flag commits its window as lost. After reset the
       front end sends one all-zero packet and drains every correction for TIMEOUT cycles after
       it. Geometry and tables accept writes only while disabled and idle.
     - ``resets`` (reset alone in a round, a window packet, a decode, a correction, a commit
       packet and the drain, and twice within one decode) and ``registers`` (writes refused
       while enabled and while a window is in flight)
   * - WR-4
     - The readout controller is reset alone and starts a new experiment without a final
       round. The last window is never ready and the new first round is held for ever.
     - serious
     - A first round that arrives before a final round closes the old experiment as if its last
       admitted round were final, flagged and counted.
     - ``wr4_no_final`` (at every point of a window)
   * - WR-5
     - ``RB_Z = 0``, so Z never commits, the ring never frees a row and the intake stalls for
       ever.
     - serious
     - A type with ``RB = 0`` counts as having committed every admitted round.
     - ``wr5_only_x`` and ``wr5_only_z`` (more rounds than the ring holds, with a final round)
   * - WR-6
     - One missing correction costs two windows: the next window's correction is drained as
       out of order and that window then times out as well.
     - minor
     - A correction that matches a later window in flight commits the older ones as lost and is
       then applied.
     - ``wr6_dropped_correction`` (exactly one window lost each time)

Commit tables on macros
~~~~~~~~~~~~~~~~~~~~~~~

Moving the commit tables from flops onto two register-file macros changed the register file's
read and write paths, so the change was read again against the specification before it
landed. The macros have no reset and take a cycle to read, which raised the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - WR-7
     - A table word is read in the cycle it is written, by a register read on the host copy or
       by the commit walk on the port copy, and the macro returns the old word, the new one or
       neither.
     - serious
     - A write waits a cycle for a table read, no read address is accepted while a write fires,
       and the port copy is written only while the block is disabled and idle.
     - ``a_table_write_alone`` in ``cbp_window_csr_chk``, ``table_strobes`` and the
       ``tables_*`` cases (reads along with writes around ENABLE and during the walk)
   * - WR-8
     - After reset, an entry never written reads as the macro's old contents, and a strobed
       write to such a word merges with them.
     - serious
     - A flag per word, cleared by reset, marks the words written since. A word without it reads
       0 and a strobed write merges with zeros.
     - ``table_strobes`` (an enable after reset finds the all-zero entries) and
       ``tables_strobes`` (strobed writes over stale contents after a reset)
   * - WR-9
     - A read at an offset inside a table page that is not a multiple of 4 takes the table path
       and is answered OKAY with the entry, where the specification asks for SLVERR and 0.
       Found in review of the change by ``tables_address_map``.
     - minor
     - The table read path also needs the two low address bits clear.
     - ``tables_address_map``

Time-out of a taken correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reset of the decoder alone was found to hang the front end after the RTL had landed. The
rule that fixes it changes when a window is decided, so it was read again in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - WR-10
     - The decoder is reset alone while it sends a correction, so the correction never gets
       its ``tlast``. Its window waits for it in flight for ever, no further window of the
       type is sent, no later correction comes to end it, and ``s_rnd`` stalls once the ring
       is full. With both types the other type's lost window waits behind it in commit order.
     - serious
     - The window timer keeps running after the correction is taken. Without a ``tlast`` by
       ``TIMEOUT + 24`` cycles after the last syndrome beat the window is lost as TIMEOUT and
       the rest of the correction is drained.
     - ``decoder_reset_hang_one_type``, ``decoder_reset_hang_two_types``,
       ``decoder_reset_rest_drain_one_type``, ``decoder_reset_rest_drain_two_types`` and
       ``correction_tlast_limit``, ``decided_in_time`` in ``cbp_window_commit_chk`` and the
       ``window_latency`` proof

Localized-statistics post-processor
-----------------------------------

The post-processor's plan was reviewed in the same way before its RTL was written. The reviewer
worked cases through it against the decoder's stream, image, bank and reset rules and
recomputed its budgets. The findings below were fixed in the plan and are part of the
post-processor's interface specification. LR-6 to LR-9 were found later, by tests written from
the specification and run against the RTL, and were fixed in both. The tests are the cases in
``dv/lsd/tests/cases``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LR-1
     - The tracker holds ``m_cor_tready`` low for 1,300 cycles while all-zero syndromes stream
       in. The decoder returns a correction every 25 cycles, a 48-entry correction queue fills
       while a 51-entry syndrome queue still forwards, and the 49th correction arrives with
       ``s_cor_tready`` high and no free entry.
     - serious
     - A syndrome entry is freed only when its correction leaves, the 48-entry syndrome queue
       holds ``s_syn`` when full, and the correction queue has 51 entries, three more for the
       stale corrections after a reset of the post-processor alone.
     - ``queue_full`` and ``cor_queue_bound`` (``m_cor`` held low behind a long job: the
       syndrome queue stalls ``s_syn``, the correction queue reaches 51 entries with three stale
       corrections and no more, ``s_cor_tready`` never falls, and every correction leaves in
       order as the model predicts)
   * - LR-2
     - The host sends beats 0 to 4 of packet P, the post-processor is reset for one cycle and
       the host resumes with beats 5 to 11. The decoder joins them into a valid P, the tap's
       copy holds seven shifted rows, and P's unconverged correction is solved against the
       wrong syndrome and marked converged with ``He ≠ s``.
     - serious
     - Every syndrome copy is checked by the decoder's tag rules (12 beats, ``tlast`` on the
       twelfth, constant ``tuser``). A correction whose copy fails passes through with
       NO_SYNDROME.
     - ``reset_syndrome`` (reset after beat 4 with the source resuming the packet, the
       correction leaves unchanged with NO_SYNDROME)
   * - LR-3
     - After a reset of the post-processor with the decoder backlogged, S10's correction meets
       the copy of S12 at the head, drop-until-match drops S12, and every later correction
       drops the next copy, so nothing is post-processed while traffic lasts. After a reset of
       the decoder alone with numbering restarted, D(0) matches B(0)'s copy and is solved
       against B's syndrome.
     - serious
     - The queued sequence numbers are compared at once. Found ``k`` deep, the ``k`` entries
       ahead are dropped. Not found, the correction passes with NO_SYNDROME and the queue is
       kept. After a reset of the decoder alone, the source does not reuse the numbers of its
       last 64 syndromes.
     - ``no_syndrome``, ``reset_correction``, ``reset_syndrome`` and ``random_resets``
       (a correction that is not found keeps the queue, and post-processing resumes with the
       first correction whose syndrome the tap saw whole), ``decoder_reset_lost`` (lost entries
       dropped and counted, the next correction solved against its own syndrome)
   * - LR-4
     - The decoder is reset while sending beat 9 of correction X. The intake files beats 0 to 14
       of the next correction Y as the rest of X, and every later correction is split across
       two entries. Stray exports hold both export buffers for good, and behind a decoder built
       without its export every job waits for an export that never comes.
     - serious
     - Both input streams are framed by ``tlast`` with a length check and a constant sequence
       number, and cut packets are discarded and counted. A stray export is released once a
       correction with another number has been classified. An export counts as missing when
       EXPORT_SKIPPED is set, when it was cut, or when NO_EXPORT is set.
     - ``decoder_reset_cut``, ``reset_correction`` and ``reset_export`` (framing recovers at
       the next packet), ``stray_exports`` and ``stray_idle`` (stray exports give their buffers
       back once another correction has passed), ``no_export`` and ``minimal_decoder`` (jobs
       without an export start at once on the priors)
   * - LR-5
     - Joined qubits are next to their own cluster's checks, so a sweep that joined nothing
       raised ``t`` to the least level among marked qubits, a joined qubit's level. ``t`` never
       rose, STUCK never fired, and most jobs ran to their deadline.
     - medium
     - A candidate is a marked qubit that has not joined. The join, the rise of ``t`` and the
       STUCK test are defined on candidates.
     - ``threshold_rises`` (several rises before SOLVED) and ``stuck`` (a syndrome outside the
       column space ends with STUCK before the deadline), both compared bit-exactly with the
       model
   * - LR-6
     - After a reset of the decoder the source numbers its syndromes from 1 again. Stray
       exports 0x6000 and 0x6001 are complete and no correction carries their numbers. No
       number from 1 on is later than theirs, so both buffers stay full for about 24,600
       corrections, ``s_post_tready`` stays low and every job passes through with DEADLINE.
     - serious
     - Rule (c) counts the classification of any other number since the export's first beat,
       so a stray is released at the next classification once no queue entry carries its
       number.
     - ``stray_restart`` and ``stray_restart_single`` (strays ahead of a numbering that
       restarts from 1), ``stray_cut``, ``stray_exports`` and ``stray_idle``
   * - LR-7
     - A job numbered ``n`` runs on its export in buffer 0. A second correction numbered ``n``
       arrives converged, and rule (a) releases buffer 0. An export numbered ``n + 100`` with
       every posterior 255 fills the buffer 30 cycles later, the job's later sweeps read their
       levels from it, and the job leaves about 216 cycles late, SOLVED with another WEIGHT.
     - serious
     - Rule (a) does not act while a queue entry classified as a job carries the number, and a
       job passed through at its deadline skips the buffer the engine reads. Only the job's own
       rule (b) releases it.
     - ``rule_a_running`` and ``rule_a_waiting``, and ``a_job_keeps_export`` of the intake
       checker in every case (the engine's buffer holds the job's complete export until the job
       ends)
   * - LR-8
     - A 12-beat syndrome is never answered, and a one-beat syndrome packet numbered ``n`` closes
       in cycle ``a − 1`` of correction ``n``. The tap's registered compare still holds the
       entry's previous number, so the entry is missed. The correction leaves as NO_SYNDROME,
       but nothing is dropped and ``SYN_COUNT`` reads 2 after it has left.
     - minor
     - The entry opened in a cycle takes its registered compare from the incoming beat's
       number, so it is found at depth 1 and the lost entry is dropped.
     - ``syn_copy_close`` (the one-beat packet closing in cycle ``a − 1``, then ``a − 2``)
   * - LR-9
     - The host lowers ``POST_BUDGET`` from 1,000 to 64 while a job waits for its export, and a
       converged correction arrives behind the job. The end-to-end checker held it to its own
       first-beat bound and stopped the run 25 cycles after its deadline, although the
       correction must wait for the job.
     - minor
     - The specification gives the first-beat bound while ``POST_BUDGET`` is not lowered with
       corrections queued, and the chained bound ``B_j`` that holds at every setting. The
       checker asserts ``B_j``.
     - ``budget_lowered``, and ``a_first_beat_in_time`` and ``a_waiting_in_time`` of the
       end-to-end checker in every case that holds ``m_cor_tready`` high, with the cover
       ``due_after_previous``
