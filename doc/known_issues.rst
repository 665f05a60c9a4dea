Known issues
============

Every open problem of the block is listed here with its reason: features or checks that are not
complete, weaknesses found in review, failing tests, and targets that are missed or not
measured. ``dv/known_failures.txt`` lists the tests that are allowed to fail, and it is empty.

Checks not complete
-------------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - full-size synthesis
     - ``make synth`` of the whole block has not finished. Yosys was stopped by the out-of-memory
       killer after technology mapping (7 GB of its own on a shared 24 GB machine), because the
       front end makes a separate copy of every instance and the eight variable-node banks alone
       map to about 930,000 cells. Every unit was synthesized and timed on its own instead
       (``syn/README.rst``), so paths between units and from the ports are not timed yet.
   * - layout
     - Only the register file (``cbp_csr``, 2,834 cells) has been laid out, and it is clean at
       both corners. The controller run (13,457 cells) was stopped in detailed routing, and the
       check-node array, the stream units, the message store, the variable-node array and the
       bank manager have not been laid out. The bank manager keeps 106,504 cells even at 2
       lanes and must be split before it fits one run. ``syn/README.rst`` lists every run.
   * - gate-level check
     - ``make gate`` has not passed. Its testbench passes on the 8-lane RTL (``make
       gate-rtl``), but the 534,471-cell netlist of the 8-lane top level, which takes about two
       hours to synthesize, was never simulated.
   * - builds below 8 lanes
     - With ``CBP_LANES`` below 8 the export buffer selects 64 bits from a narrower column and
       the build does not compile.
   * - formal step proof
     - The ``steps`` proof of ``make formal`` is bounded at 64 cycles from reset. Neither pdr nor
       k-induction closed it within the time the target may take. Later steps are checked by the
       simulation assertion ``command_before_cutoff`` only.
   * - formal latency bound
     - The end-to-end bound (the last correction beat within BUDGET cycles) is not proved. It is
       checked by the assertion ``correction_within_budget`` in every top-level test that holds
       ``m_cor_tready`` high.
   * - coverage of the counter saturation
     - The saturating arm of the 32-bit event counters in ``cbp_csr`` needs 2^32 events and is
       never hit. It is left uncovered rather than excluded, because it can be reached.
   * - coverage of the ``ITER_NEXT`` clamp
     - No case writes 0 to ``ITER_NEXT``, so the clamp to 1 in ``cbp_csr`` is not covered.
   * - mutant run time
     - ``make mutants`` took 31 minutes on eight cores shared with other jobs. On an idle machine
       we expect 12 to 14 minutes, and about 45 minutes on two cores.
   * - mutant waivers
     - m07 (wrong only in the first cycle after reset, which every decode start clears) and m13
       (the result's ``cut_off`` field has no reader). Both reasons are in
       ``dv/mutants/table.tsv``.

Not tested
----------

.. list-table::
   :header-rows: 1

   * - case
     - reason
   * - reset in the same cycle as a swap write or a first configuration beat
     - No case puts them in one cycle.
   * - a packet carried on across a reset
     - The readout controller always drops a packet that a reset cuts.
   * - hold-off by a queued all-zero or rejected syndrome
     - The specification states it, and the RTL holds the port off for every queued syndrome,
       but no case checks it.
   * - ``ERROR.SWAP_REFUSED`` cleared in the cycle of a new refusal
     - One AXI4-Lite master cannot put the clear and the refusing write in one cycle.

Weaknesses found in review
--------------------------

.. list-table::
   :header-rows: 1

   * - finding
     - state
   * - variable-node state in flops
     - The variable state of a column bank (8,640 bits) and the row states (13,056 bits) are
       packed vectors of flops, so they never meet the 4,096-bit memory rule of the flow. The
       row states need flops for their two merge ports, but the variable state should sit behind
       the RAM wrapper. This is most of the block's area and the reason it cannot go through
       layout whole.
   * - assertions that restate an assignment
     - Seven checker assertions cannot fail, because they compare two signals that the RTL
       assigns from the same expression: ``take_pairs_start`` and ``command_epoch``
       (``cbp_iter_ctrl_chk``), ``a_read_only_cn`` (``cbp_msg_store_chk``),
       ``handoff_is_handshake`` (``cbp_relay_sel_chk``), and ``ready_is_not_full``,
       ``rejected_matches_tags`` and ``queued_status`` (``cbp_ingress_chk``). They are not
       counted as checks of the handshakes.
   * - unused ``cut_off`` field
     - The selector hands a ``cut_off`` flag to the egress, which does not read it. The cut-off
       counter is fed by the controller.
   * - bare bit ranges in the loader
     - Header and ordering-entry fields are written as bit ranges in ``cbp_cfg_loader`` and
       ``cbp_sched_builder``, and the entry layout is kept in both files.
   * - ports deep into the block
     - ``m_cor_tready`` reaches the controller's next state through the handoff in one cycle,
       the last syndrome beat feeds the 768-bit all-zero test directly, and ``rst_n`` gates the
       ready and valid outputs combinationally. The SDC gives these ports 30 % of the period, and
       they are not timed until the full-size synthesis finishes.
   * - loader CRC path
     - +154 ps before placement in the unit synthesis of ``cbp_cfg_loader``, the thinnest
       margin found.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 575 MHz on ASAP7
     - Not measured for the whole block, because the full-size synthesis has not finished. Every
       unit has positive slack before placement in its own synthesis (worst +154 ps, the
       configuration loader), after the loader's ordering checks were rewritten from about
       -950 ps.
   * - median latency of converged decodes at most 350 cycles
     - Met: 119 cycles over 60 decodes of the maximum code at 1 % (case ``latency_max``,
       ``make test``).
   * - bit-exact failures at most 1.25 times the float64 failures on 20,000 samples
     - Met: 72 against 78 failures, a ratio of 0.92 (``make accuracy``).
   * - BUDGET bound for every decode in the suite
     - Met: the longest last-beat latency is 1,120 cycles (``deadline_all_stall``,
       ``make test``). The bound is promised for BUDGET of at least RESERVE only.
