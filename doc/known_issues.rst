Known issues
============

Every open problem of the block is listed here with its reason: features that are not built or
not tested yet, failing tests, and targets that are missed or not measured.

Features not built or not tested
--------------------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - bank swap under traffic
     - Built (swap refusal during a load and in the cycle of a first configuration beat, binding
       of a syndrome to the bank active at its last beat, hold-off of the configuration stream
       while the inactive bank is referenced). Only the swap after a load, with no traffic, is
       run at the top level. The cases of a swap written mid-packet, at a last beat, with a
       syndrome queued, during a load and together with a first configuration beat are not
       written yet.
   * - reload of a slot while its last correction and export leave
     - Not tested at the top level.
   * - reset in mid-traffic on every port
     - ``reset_mid_decode`` resets during a decode and accesses the ports in the first cycle
       after it. Resets in the middle of a syndrome packet, a table load, a correction and an
       export are not tested at the top level.
   * - formal proofs
     - ``make formal`` does not exist yet. The order of correction sequence numbers and the
       deadline cut-off are checked by simulation only.
   * - mutant table
     - All 30 rows of ``dv/mutants/table.tsv`` were run. 18 are killed, m07 is waived and m19
       is proved equivalent, and these 20 run in CI. Ten survive with neither a new test nor a
       proof yet: m05, m10, m11, m13, m14, m16, m20, m22, m23 and m24. ``dv/mutants/README.rst``
       says for each what would catch it. ``make mutants`` fails until they are settled.
   * - coverage
     - ``make coverage`` (90 % of lines and branches with reasoned exclusions, and the test
       plan's cover points) does not exist yet.
   * - layout
     - ``make pnr`` does not exist yet. Synthesis maps about 2 million generic gates, far past
       the 40,000 cells one layout run can take, so layout must go unit by unit or at reduced
       sizes.

Failing tests
-------------

None of the tests in ``make test`` fails at present. ``dv/known_failures.txt`` lists every test
that is allowed to fail, with its reason, and is empty.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 575 MHz on ASAP7
     - Not measured. ``make synth`` has not finished a full run yet, so no slack figure exists.
   * - median latency of converged decodes at most 350 cycles
     - Not measured in RTL simulation yet. The reference model predicts 172 to 200 cycles on
       the maximum code at 1 % (``summary.txt`` of the generated cases), which is not the
       required measurement.
   * - bit-exact failures at most 1.25 times the float64 failures on 20,000 samples
     - Met in the model: 72 against 78 failures, a ratio of 0.92 (``make accuracy``).
