Sliding-window front end: test plan
===================================

The front end is checked against a transaction-level model in ``dv/window/model``, written from
the interface specification. The model takes the register settings, the rounds of a reset
segment and the decoder's answer to each window, and gives every syndrome packet and commit
packet of each type in order, plus the register values that cannot depend on timing. The case
generator (``gen_cases.py``) writes one JSON file per case into ``dv/window/tests/cases``, in
the format of ``dv/window/case_format.rst``, and the testbench replays it.

Timing and the model
--------------------

The contents of every packet follow from the rounds and the corrections alone. What depends on
cycles is how the X and Z packets interleave (and so the sequence numbers) and whether a
correction beats its time-out. The testbench therefore checks each type's packets in order and
checks SEQ against the number it saw on the window packet, and the generator only asks for fates
that cannot go two ways:

* A normal correction starts at most 700 cycles after its packet, and TIMEOUT is 1200 or more.
  Queued behind the other type's correction it still starts well inside the time-out, because at
  most two windows are in flight.
* A missing or late correction is used only where no other window can be in flight (one-type
  geometries), or where rounds come 3,000 cycles apart so that each pair of windows settles
  before the next round. Then a missing X correction is skipped by the Z correction right behind
  it and a missing Z correction times out.
* Rejected, malformed and extra unmatched corrections arrive in time, so their fate is fixed by
  their contents.
* In the joined cases every decode is repeated with the decoder busy and with the other type's
  packet queued behind it, and the case is built only if all results agree. In ``joined_wr1``
  the first X window must also run to the cut-off in every one of these repeats.

``CNT_STALL`` is checked only where the specification fixes it: zero at the sustained rate with
``C = 3`` and at least one where the ring must fill. ``CNT_DRAINED`` is the model's count of
unmatched corrections plus the stale corrections the testbench sent after each reset.

Cases
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - case
     - what it covers
   * - ``basic_toric``
     - two memory experiments on the toric window codes, true faults as corrections
   * - ``wr1_two_buffers``
     - a non-converging X window at the longest delay, an all-zero Z window behind it, 96-entry
       tables, ``m_commit`` ready 15% of cycles (WR-1)
   * - ``wr2_rate_c3``, ``wr2_rate_c1``
     - a round every 575 cycles with every correction at the deadline, ``W · RB = 12``, 96-entry
       tables: no stall with ``C = 3``, stalls counted and commits exact with ``C = 1`` (WR-2)
   * - ``resets``
     - a reset alone in a round, a window packet, a decode, a correction, a commit packet and the
       post-reset drain, and twice within one decode, each with an access on every port in the
       first cycle after it and a read-back of the reset values (WR-3)
   * - ``registers``
     - refused enables for every geometry rule, refused writes while enabled and while a window
       is in flight, error responses, the TIMEOUT floor, unused bits, counter clear and
       write-one-to-clear (WR-3)
   * - ``wr4_no_final``
     - first rounds with no final round before them, at every point of a window (WR-4)
   * - ``wr5_only_x``, ``wr5_only_z``
     - one-type geometries over more rounds than the ring holds, with missing and late
       corrections (WR-5)
   * - ``wr6_dropped_correction``
     - one missing correction of each type: exactly one window lost each time (WR-6)
   * - ``w_rb_12``, ``c_w_minus_1``
     - ``W · RB = 12`` in three geometries and ``C = W − 1`` at ``W`` of 2, 3, 4 and 12
   * - ``full_ring``
     - rounds back to back with slow corrections, so the ring fills and ``s_rnd`` stalls
   * - ``final_mid_window``
     - experiments of 1 to 9 rounds, so the final round falls at every place in a window
   * - ``experiments_back_to_back``
     - ten short experiments with no gap, and a first round without FIRST after a final round
   * - ``random_*``
     - random geometries, tables, rounds of the wrong length, fates and backpressure on
       ``m_syn`` and ``m_commit``; ``_lanes2`` runs on the two-lane build
   * - ``joined_decoder``
     - the front end joined to ``cbp_top`` with the decoder's model in the loop, ten Z-basis
       memory experiments at ``p = 0.01``; the logical failure count is in the case file
   * - ``joined_wr1``
     - WR-1 behind ``cbp_top``: ``ITER_FIRST`` at 255, so an X window that does not converge runs
       to the cut-off (its last beat at age 1,093 in the model), an all-zero Z window right
       behind it, ``TIMEOUT`` at its floor of 1,200, 96-entry tables padded with cancelling
       frame and boundary pairs in shuffled order and ``m_commit`` ready 10% of cycles, then
       four Z-basis memory experiments. Both corrections must meet BUDGET with ``s_cor_tready``
       high and neither window may be lost.

The model's own tests (``python3 -m pytest dv/window/model``) check it against facts that do not
come from it: zero detectors in a noiseless experiment, two detectors from one measurement
error, clean later windows after correct commits, the worked example of the specification
(``RB = 1``, ``W = 3``, ``C = 2``) and a table-walk rotation worked by hand. They also check
that the committed case files are what the generator writes.
