.. ===========================================================================
.. design_review.rst : faults found in the plan and their fixes
.. ===========================================================================

===========================
Driffield-ACL Design Review
===========================

1 Findings
==========

The plan was reviewed against the requirements before design work, by
working concrete cases through it: operations that meet on the same state,
full queues, errors and resets in mid-operation, and the cycle budgets. A
second reading of the plan added cases R-15 to R-19, and a review of the
revised slot-record storage, flop-table checks and scrubber added R-20 to
R-24. A review of the flop-table recovery without reset and of the
per-tile resolver added R-25 to R-28. Each finding is listed in the
following table with the failing case, its severity, the fix taken into
the specification (or the reason for none) and the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R-1
     - The output is held back during a drain, the command queue fills, a
       push is dropped silently, and a later commit publishes a batch
       without that command.
     - High
     - A push into a full queue gets SLVERR and sets a sticky overflow. Every
       push is refused until software clears it.
     - ``QueueOverflowTest`` (top level) and ``test_full_queue_overflow``
       (unit, ``test_host.py::test_host_regs_sim``)
   * - R-2
     - A double-bit error in the engine copy of a chunk-table word is read
       by the resync or a walk, and the bad ID corrupts later updates and
       counts.
     - High
     - The L and E copies back each other up, and only a word bad in both
       is poisoned.
     - ``ChunkEngineSingleTest``, ``ChunkEngineDoubleTest``,
       ``ChunkEngineScrubTest`` and ``ChunkEngineRereadTest`` (top level), ``engine_copy_rebuild`` in
       ``test_engine.py`` (the engine reads the word again after the tile
       rebuilds E), and the tile unit tests of E rebuilt from L
       and L rebuilt from E (``engine_read_rebuilds_engine_copy`` and
       ``scrub_chunk_tables`` in ``test_tile.py::test_tile``). A word bad in
       both copies is made with ``ERR_INJECT.BOTH_COPIES`` in
       ``ChunkBothCopiesTest`` (top level) and also tested by
       ``both_copies_injection`` and ``poison_write_marks_both_copies`` in
       ``test_tile.py::test_tile``.
   * - R-3
     - Modify action on a TCAM rule is either visible before the commit or
       lost.
     - High
     - TCAM entries carry a per-bank action column and counter generation.
     - ``TcamModifyTest`` (top level), and ``tcam_modify_and_counters`` and
       ``tcam_entry_reuse_across_commits`` in ``test_engine.py``
   * - R-4
     - One tile of a live IPv6 gang is set to IPv4, so the gang AND mixes
       profiles.
     - High
     - A command that would leave part of a gang IPv6 is refused with
       ``GANG_NOT_ALIGNED``.
     - ``TileToGangTest`` (top level)
   * - R-5
     - A wildcard rule among 40 distinct vectors is deleted, and the purge
       needs 81 vectors, so the delete is refused forever.
     - High
     - A delete clears the shadow record first, so the rule always leaves
       at the commit, and leaves the slot stale when the purge fails.
     - ``StaleDeleteTest`` (top level), and ``partial_purge_wildcard_among_39``
       and, in ``make test-full``, ``wildcard_among_exact_rules`` in
       ``test_engine.py``
   * - R-6
     - A slot is deleted and reinserted in one batch, and old-epoch hits
       during the drain mix with the new rule's counts.
     - Medium
     - Two counter columns per rule, selected by a generation bit in each
       bank's record.
     - ``CounterGenerationTest`` (top level)
   * - R-7
     - Scrubber slots were in neither budget, so they cost headers and push
       the landing time past 1,200 cycles.
     - High
     - The scrubber uses idle cycles and the RAM stages that engine slots
       leave unbound, never asks for a slot while a header waits, and has a
       starvation guard that is off after reset.
     - ``ScrubThroughputIdleTest``, ``ScrubThroughputUpdatesTest``,
       ``ScrubLandingTimeTest``, ``ScrubGuardSixteenTest`` and
       ``ScrubGuardFourTest`` (top level). With the tile walk connected,
       the guard costs 0.0458 of the headers at 16 cycles and 0.0884 at 4
       cycles under saturated input (bounds 0.0625 and 0.25).
   * - R-8
     - Flop tables had no check bits, so a flipped reference count frees a
       referenced vector.
     - Medium
     - Check bits on every table. Engine reads check before use. An
       uncorrectable lane metadata word is rebuilt from the chunk table and
       the vector while the engine is idle.
     - Unit tests with injected errors: ``injected_errors`` and
       ``data_bit_injection`` (``test_tile.py::test_tile``),
       ``record_injection`` (``test_tile.py::test_prio_resolve``),
       ``upset_every_record`` (``test_edge.py::test_port_range``),
       ``upset_every_entry`` (``test_edge.py::test_tcam``) and
       ``step_counts`` (``test_lane_meta.py``). ``VectorMidUpdateTest``,
       ``SlotMasterDoubleTest``, ``LaneMetadataRebuildTest`` and
       ``LaneMetadataScrubTest`` (top level), ``lane_metadata_rebuild``,
       ``lane_metadata_rebuild_retry_20``,
       ``lane_metadata_rebuild_retry_100``,
       ``lane_metadata_rebuild_other_tiles`` and
       ``lane_metadata_rebuild_restarted`` in ``test_engine.py``. The rebuild bound under saturated input and a
       command stream is measured by ``MetadataSaturatedBoundTest``, and its
       restart by a commit and by each boundary command, against an insert
       into another tile that keeps its progress, by the
       ``MetadataRestart`` tests (top level).
   * - R-9
     - An uncorrectable counter word is rewritten with fresh check bits by
       the next hit, and read-and-clear returns wrong counts as good.
     - Medium
     - The word stays marked and its read-and-clear returns the
       uncorrectable status.
     - ``CounterDoubleTest`` (top level), and ``uncorrectable_mark`` and
       ``data_injection`` (counter unit, ``test_edge.py::test_counters``)
   * - R-10
     - A command pushed in the first cycle after reset runs during
       initialization and is overwritten by the initialization sweep.
     - Medium
     - The engine and the scrubber wait for initialization. Pushed commands
       wait in the queue.
     - ``ResetTest`` (top level)
   * - R-11
     - A resync of per-bank counts in one-port RAM takes 512 cycles, past
       the 300-cycle bound.
     - Medium
     - Lane metadata is one-read one-write and the counts, free list and
       table copy are done in one pass.
     - ``CommitTimeTest`` (top level) measures drain and resync
   * - R-12
     - A signature match whose confirming compare fails still needs a write,
       so an insert takes 768 cycles of vector phase, and measured from
       before a commit it passed 1,200.
     - Medium
     - The budget counts three slots per touched ID, and the landing time is
       measured from the command's start. A vector read also compares the
       stored vector with the candidate it replaces, so fewer compares are
       needed.
     - ``LandingTimeTest`` (top level), and in ``test_engine.py``
       ``collision_landing_after_commit`` (641 cycles with 30 colliding
       committed vectors), ``collision_landing_full_chunk`` (1,087 cycles
       with 62 colliding vectors that only the shadow bank holds) and
       ``landing_plan_worst_case`` (1,095 cycles over 63 touched IDs)
   * - R-13
     - The tile merge and the TCAM merge are five compare levels planned
       into two stages.
     - Low
     - Three stages for the merges, latency 23.
     - ``make synth`` timing of ``dacl_prio_merge``, which holds both
       merges, with the 12-tile parameters (``doc/timing.rst``, sections 3.1
       and 3.3), and its layout at 3 tiles by ``make pnr-unit``
       (``doc/layout.rst``, section 4)
   * - R-14
     - With all TCAM entries valid a TCAM rule cannot be replaced in one
       batch.
     - Medium
     - None. Double-banking the 624-bit content doubles the TCAM flops. The
       specification states that replacement needs one free entry.
     - ``RuleIdEdgesTest`` (top level)
   * - R-15
     - An IPv6 gang can never be returned to IPv4 or disabled, because only
       single tiles can be named for those profiles.
     - High
     - A profile command with the whole-gang bit names an aligned gang for
       any profile.
     - ``TileToGangTest`` (top level)
   * - R-16
     - A bit flips in a TCAM entry or slot record, and lookups use the
       unchecked record until a sweep finds it, so a deny is missed with
       the error flag clear.
     - High
     - Every flop record has a registered bad flag from its overall parity. A
       header that depends on a bad record gets the error result, and a
       repair port per table corrects a single-bit upset within a few
       cycles.
     - ``SlotLookupCommitTest``, ``TcamSingleTest`` and ``BoundarySingleTest``
       (top level), the unit tests ``lookup_parity_error_and_repair`` and
       ``upset_repair_window`` (``test_tile.py::test_prio_resolve``),
       ``upset_every_entry`` (``test_edge.py::test_tcam``) and
       ``upset_every_record`` (``test_edge.py::test_port_range``), and
       ``TcamValidBitTest`` (top level, an upset of the shadow bank's
       bits, which no header may see).
   * - R-17
     - A purge over the budget is all or nothing, so with 40 live vectors a
       deleted wildcard rule's slot stays stale for as long as those rules
       remain.
     - Medium
     - A purge over the budget cleans whole vectors, in ascending order of
       the lowest shadow table entry that points at each, while the budget
       holds, and leaves the slot stale.
     - ``PartialPurgeTest``, ``PartialPurgeOrderTest`` and
       ``MaintenanceShareDenseTest`` (top level), ``RandomBudgetTest`` (top
       level, ``make test-full``), and ``partial_purge_wildcard_among_39``,
       ``partial_purge_over_commits``, ``stale_insert_unchanged_reads``,
       ``stale_slot_insert`` and, in ``make test-full``,
       ``wildcard_among_exact_rules`` in ``test_engine.py``
   * - R-18
     - A batch that writes one slot twice flips the shadow counter
       generation back onto the live rule's column and clears its counts.
     - Medium
     - An insert sets the shadow generation to the inverse of the active
       bank's generation.
     - ``SlotRewriteTest`` (top level)
   * - R-19
     - A delete whose purge reads an uncorrectable vector is both refused
       and removed, depending on which rule is read.
     - Medium
     - The record stays cleared, the slot is left stale, the completion is
       ``DONE_STALE`` and the interrupt is raised.
     - ``vector_double_error`` and ``lane_metadata_double_error`` in
       ``test_engine.py``, and ``PurgeVectorDoubleTest`` (top level).
   * - R-20
     - Action column and counter generation are moved to a RAM that every
       lookup reads, so the resync cannot copy them through its busy port
       within 300 cycles.
     - High
     - They stay in the lookup copy of the slot records, covered by its
       parity check, and are selected for the winner by slot index after
       the per-tile minimum. The master copy is never read by lookups and
       resyncs in 64 cycles (specification, section 5.1).
     - ``CommitTimeTest`` (top level) and the winner rule-bit tests
       ``rule_bits_on_ties`` and ``upset_in_selection_cycle`` of
       ``test_tile.py::test_prio_resolve``. The resolver slice of the
       12-tile top level meets the clock before placement (``make synth``,
       ``doc/timing.rst``, section 3).
   * - R-21
     - The scrubber reads a master slot record that the resync has not yet
       reached and rewrites the lookup copy from it, so a rule inserted in
       the last batch disappears at the next commit with no error flag.
     - High
     - Repair and sweep leave a table alone while a resync runs on it, and
       a write-back is dropped if either copy was written after the read.
       The same holds for the L and E copies of chunk tables.
     - ``ResyncInjectionTest`` (top level). The unit tests
       ``resync_under_sweep_and_repair`` and
       ``write_back_dropped_after_newer_write``
       (``test_tile.py::test_prio_resolve``) and ``scrub_write_back_rules``
       (``test_tile.py::test_tile``) drop write-backs during a resync and
       after a newer write.
   * - R-22
     - An upset clears the valid or type bit of a TCAM entry, the entry's
       check is skipped because headers depended only on valid entries of
       their family, and a deny is missed with no error flag.
     - High
     - Every header depends on every TCAM entry, whatever its valid and
       type bits.
     - ``TcamValidBitTest`` and ``TcamValidBitCommitTest`` (top level) and the TCAM
       unit test of bad flags on invalid entries (``upset_every_entry`` in
       ``test_edge.py::test_tcam``).
       ``ERR_INJECT`` reaches only the bank bits that the engine writes,
       which are those of the shadow bank, so the active bank's valid bit is
       upset at the top level only when the commit of
       ``TcamValidBitCommitTest`` flips the banks before the repair.
   * - R-23
     - One correctable upset in a boundary or TCAM entry turns every header
       of its bank or family into an error result until the sweep arrives,
       which under saturated input may be never.
     - High
     - Each flop table has its own repair port (priority encoder over the
       bad flags, one decoder, write-back) that needs no pipeline slot.
     - ``TcamSingleTest`` and ``BoundarySingleTest`` (top level), and the
       repair windows checked by ``upset_every_entry``
       (``test_edge.py::test_tcam``), ``upset_every_record``
       (``test_edge.py::test_port_range``) and ``upset_repair_window``
       (``test_tile.py::test_prio_resolve``).
       ``BoundaryMarkedRepairTest`` (top level) measures the window beside
       a poisoned boundary (R-27).
   * - R-24
     - A two-bit upset in one lookup record keeps its parity, so a changed
       priority picks the wrong rule with no error flag.
     - Medium
     - A background sweep decodes every record, or rewrites it from the
       master, at least every 1,024 cycles with no update (the
       specification gives one pass per 512 cycles for the slot records and
       the port boundaries and per ``4 x TcamEntries`` cycles for the
       TCAM). The remaining
       window is a stated limit (known issues). A master word with a
       double-bit error is rebuilt from the lookup copy.
     - ``SweepPeriodTest`` and ``SlotMasterDoubleTest`` (top level). The
       master rebuild under saturated input that matches in the tile is
       measured by ``MasterRebuildMatchingTest`` (top level) and by
       ``rebuild_under_matching_traffic`` in
       ``test_tile.py::test_prio_resolve``.
   * - R-25
     - A three-bit upset poisons the content of a TCAM entry valid in both
       banks, so every header gets the error result, and the delete is
       refused because the shadow valid bit shares the entry's check bits.
       Only a reset ends the outage.
     - High
     - The bank bits carry check bits of their own. A header depends on the
       bank bits of its bank of every entry and on the content only of
       entries valid in its bank. A delete writes poisoned bank bits
       invalid, so a delete and a commit end the error results, and an
       insert after the resync rewrites the content.
     - ``TcamContentRecoveryTest`` and ``TcamBankBitsRecoveryTest`` (top
       level)
   * - R-26
     - A boundary of the shadow bank that was not written since the last
       resync is poisoned. The next commit makes it live, every header gets
       the error result, and the resync copies it over the only clean copy.
     - High
     - Every versioned flop record has a written flag, cleared by the
       resync. While it is clear, the repair restores a poisoned record from
       the other bank, and the resync copies only written records.
     - ``BoundaryShadowRestoreTest``, ``BoundaryActiveRestoreTest`` and
       ``ProfileRestoreTest`` (top level). No top-level test arms an
       injection of the default action for a resync, so its restore from
       the other bank is not reached at the top level. The action
       formatter unit test ``default_restore_from_other_bank``
       (``test_edge.py::test_action_format``, at 1 and 12 tiles) covers
       it.
   * - R-27
     - A poisoned boundary waits for software with its bad flag set, so the
       repair's priority encoder returns it every time, and a later
       single-bit upset in another boundary of the field gives error results
       until the sweep.
     - High
     - A known-uncorrectable mark per record, set by the repair and cleared
       by any write. The repair skips marked records and headers still see
       them. The restore boundary command rewrites a lost boundary or count,
       checked against the sorted order.
     - ``BoundaryMarkedRepairTest`` and ``BoundaryDoubleTest`` (top level),
       and for the other tables ``ProfileDoubleTest``,
       ``DefaultActionDoubleTest``, ``SlotMasterDoubleTest`` and
       ``TcamBankBitsRecoveryTest`` (top level)
   * - R-28
     - The bad flag is registered, so an upset of the winner's action column
       in the cycle of its selection is read while the flag is still clear,
       and the action is wrong with the error flag clear.
     - Low
     - The selected bits are registered with the slot index, and the
       record's bad flag is checked one stage later.
     - ``upset_in_selection_cycle`` in ``test_tile.py::test_prio_resolve``

2 Covering Tests Not Passing
============================

Every test named in section 1 is defined in ``dv/`` and run by a pytest
entry of ``dv/tests``. A top-level test is named by its class, and a unit
case by its cocotb test with the pytest entry that runs it. The cases of
``test_engine.py`` are named by their cocotb test in
``dv/engine/engine_tb.py``. Their pytest IDs are the group names of
``GROUPS`` in ``dv/tests/test_engine.py``, followed by the case name in a
group of several (for example ``partial_purge_39`` for
``partial_purge_wildcard_among_39`` and
``vector_phase-landing_plan_worst_case``). The tests of
``make test`` among them ran in the CI run confined to two CPUs on commit
104a4fc (``doc/testplan.rst``, section 7.3), in which 323 tests passed, and
no test is marked as an expected failure (``doc/known_issues.rst``,
section 1). In the two earlier CI runs on commit 9ff38ba,
``landing_plan_one_e_rebuild`` and ``landing_plan_two_e_rebuilds`` failed
as expected. They are not named in section 1, and they carry no
expected-failure mark since the engine reads kept E words again in place of
a second walk. Named tests that only ``make test-full`` runs
(``RandomBudgetTest`` and ``wildcard_among_exact_rules``) were not run in
those CI runs.
