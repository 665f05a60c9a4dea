Known issues
============

Every open problem of the block is listed here with its reason: failing tests, missed targets
and features that are not built yet.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - mutant table and its CI run
     - not started
   * - coverage and formal targets
     - not started, they follow once every unit runs at the top level
   * - synthesis and timing (``make synth``) and layout (``make pnr``)
     - not started

Failing tests
-------------

None listed.

Missed targets
--------------

No target has been measured yet.
