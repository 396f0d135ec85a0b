.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and open points
.. ===========================================================================

===========================
Driffield-ACL Known Issues
===========================

1 Failing Tests
===============

The top-level tests in the following table fail and are kept in the suite.
Each failure is given as the stimulus, the expected outcome and the
observed outcome.

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
     - Reason
   * - ``CounterGenerationTest``, ``RandomSeedBirch``, ``RandomSeedCedar``
     - Slot 256 holds a rule (generation 1), is read and cleared, and tile 1
       is assigned the IPv4 profile. After the commit the same rule is
       inserted again, committed and hit by five headers of 100 bytes. The
       read and clear is expected to give generations (0, 0) and counts
       (5, 500) in generation 0. It gives generations (1, 1) and the counts
       in generation 1.
     - The specification does not say whether an assign-profile command
       keeps the counter generation of the slot records it clears. The
       model keeps it, as a delete does (the block agrees for a delete).
       The block resets it to 0. Open until the specification states the
       rule.
   * - ``RandomBudgetTest``
     - Seed ``random_budget_dense``, round 7, command 110 of the stream:
       insert of a wildcard rule (priority 28) into tile 0 slot 114. Before
       it, chunk memory 1 of tile 0 holds 22 vectors in the active bank and
       25 in the shadow bank, 46 distinct in all, and 46 after the insert.
       ``DONE`` is expected and ``NO_VECTOR_SPACE`` is returned. Later
       commands of the stream diverge in turn (16 more completions).
     - Every status before this command agrees, and no result differs. The
       model figures are confirmed by a brute-force count in
       ``test_budget_matches_brute_force_on_dense_stream``. The
       shorter cases ``BudgetReuseTest`` and ``BudgetChurnTest`` pass, so
       the cause is not yet isolated.
   * - ``RuleIdEdgesTest``
     - With three tiles, modify action and delete of rule 768 (no slot)
       are expected to return ``SLOT_EMPTY``. Both return ``MALFORMED``.
     - Section 7.2 gives ``SLOT_EMPTY`` for a modify of any rule that is
       not live, and lists no ``MALFORMED`` for modify or delete. The
       specification does not name the status of a rule ID that names no
       slot, so either the block or the specification must change.

2 Missed Targets
================

No measured target is missed. The figures of the last run are given in the
following table, printed by ``make test``.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
   * - Lookup latency
     - 23 cycles, at most 28
     - 23 cycles for every header
   * - Throughput without updates
     - 1 header per cycle
     - 1.000 (2,000 headers in 2,000 cycles)
   * - Throughput with back-to-back updates
     - At least 0.667 header per cycle
     - 0.984
   * - Insert or delete landing time
     - At most 1,200 cycles
     - 418 cycles worst (IPv6 insert), 340 to 347 for IPv4
   * - Commit drain and resync
     - At most 330 cycles
     - At most 168 cycles from the push

3 Open Points in the Specification
==================================

The model takes the readings in the following table where the
specification is silent. The tests that depend on a reading are named.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading of the model
     - Test
   * - Insert with a rule ID that names neither a tile slot nor a TCAM
       entry
     - ``MALFORMED``
     - ``RuleIdEdgesTest``
   * - Modify action or delete with such a rule ID
     - ``SLOT_EMPTY``, as the slot is neither live nor stale
     - ``RuleIdEdgesTest``
   * - ``MALFORMED`` for a TCAM insert ("as above")
     - Priority only. The port words of a TCAM rule are value and mask, so
       ``lo > hi`` does not apply. Random TCAM rules keep the value within
       the mask, so both readings agree in the tests.
     - None
   * - Stale slots and ``BOUNDARY_IN_USE``
     - A stale slot counts as a rule of the shadow bank, because its bits
       are still in the port chunk tables
     - ``RandomSeed*``
   * - Counter generation after an assign-profile command
     - Kept (see section 1)
     - ``CounterGenerationTest``
   * - Generation bits of the default rule in a read-and-clear completion
     - Both zero
     - ``RuleIdEdgesTest``
   * - Completion word 2 bits 8 and 9 and words 3 to 7 for commands other
       than read and clear
     - Not checked
     - None
   * - Port chunk entries beyond the last interval in the vector budget
     - They hold the zero vector or a copy of the last interval, so they
       add no distinct vector
     - ``RandomSeed*``, ``RandomBudgetTest``
   * - Queue level at which a push is refused
     - 64, the level read just before the refused push
     - ``QueueOverflowTest``

4 Not Yet Tested
================

Error injection and the error paths (error results, ``UNCORRECTABLE``
statuses, error logs and counts, the scrubber) have no top-level test yet.
Counter saturation, byte strobes and the read-during-write cases of
section 9 of the specification are not tested either.
