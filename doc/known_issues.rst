.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and open points
.. ===========================================================================

===========================
Driffield-ACL Known Issues
===========================

1 Failing Tests
===============

The tests in the following table fail and are kept in the suite. They are
marked as expected failures in pytest (``strict=False``), so they do not stop
``make test``, and a test that starts to pass is reported as XPASS.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Failure and reason
   * - ``RandomBudgetTest``, ``MaintenanceShareDenseTest`` (``test_top.py``)
     - The engine refuses an insert with ``NO_VECTOR_SPACE`` where the
       budget rule of the interface specification (section 7.3) allows it.
       A lane counts the new vectors it needs against the free IDs at the
       command's start, which is stricter than the rule when the command
       replaces vectors that only the shadow bank uses. In
       ``MaintenanceShareDenseTest`` the active and shadow banks hold 29
       distinct vectors each (58 of 64) and the wildcard insert of rule 376
       is refused.
   * - ``collision_landing_full_chunk`` (``test_engine.py``)
     - The same budget check refuses a wildcard insert over 62 colliding
       vectors that only the shadow bank holds.
   * - ``StaleDeleteTest`` (``test_top.py``), ``PartialPurgeTest``
       (``test_top_update.py``), ``stale_wildcards``, ``partial_purge_39``,
       ``partial_purge_commits``, ``stale_slot_insert`` (``test_engine.py``)
     - The partial purge is specified and modelled but not built. The
       engine's purge is all or nothing, so a vector that the model cleans
       keeps the slot bit (for example ID 1 of chunk 0 after the delete of
       wildcard slot 200 among 39 exact rules).
       ``StaleDeleteTest`` also still expects ``DONE_STALE`` at its second
       delete, where the model now gives ``DONE``.
   * - ``StalledCounterReadTest`` (``test_top_update.py``)
     - The engine takes a maintenance slot as gone 46 cycles after its
       grant, because it does not see the stage enable. A read and clear
       pushed behind a delete, with a 400-cycle output hold starting 160
       cycles after the pushes, completes with sequence number 11772 and
       (572 packets, 45,124 bytes) where headers 11103 to 11771 give (585,
       46,100).
   * - ``ChunkLookupSingleTest``, ``ChunkLookupDoubleTest``,
       ``ChunkLookupScrubTest``, ``ChunkEngineSingleTest``,
       ``ChunkEngineDoubleTest`` (``test_top_errors.py``)
     - An injection into chunk table L or E is taken by the insert (``ARMED``
       clears), but no corrected or uncorrectable error is logged or counted
       and no error result is seen. The cause has not been found.
   * - ``VectorMidUpdateTest`` (``test_top_errors.py``)
     - An insert refused with ``UNCORRECTABLE`` after a double-bit vector
       error logs no error and leaves ``IRQ_STATUS.UNCORRECTABLE`` clear.
   * - ``SlotMasterDoubleTest`` (``test_top_errors.py``)
     - A modify action over a slot whose master record is uncorrectable
       returns ``UNCORRECTABLE``. The master is rebuilt from the lookup copy
       only in a cycle where the tile's AND vector is empty, which the test
       does not wait for.
   * - ``BoundaryDoubleTest`` (``test_top_errors.py``)
     - Removing a boundary whose record is poisoned returns
       ``UNCORRECTABLE``. A poisoned boundary list is cleared only by a
       resync from the clean bank, so its headers keep error results.
   * - ``TcamValidBitTest`` (``test_top_errors.py``)
     - A data-bit upset of a deny entry's bank bits is corrected and logged,
       but no header got the error result in the repair window.
   * - ``ProfileSingleTest``, ``ProfileDoubleTest`` (``test_top_errors.py``)
     - Profiles have no check bits in this build, so an injection into
       table 11 is never taken.
   * - ``DefaultActionSingleTest``, ``DefaultActionDoubleTest``,
       ``ResyncInjectionTest``, ``VectorScrubTest`` (``test_top_errors.py``)
     - Written against earlier states of the default-action injection, the
       slot-record resync and the scrubber's tile walk, which have changed
       since. They may pass now and are reported as XPASS if they do.

2 Targets
=========

The measured targets are given in the following table, each with the test or
make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Limit
     - Measured
   * - Lookup latency
     - Fixed, at most 28 cycles
     - 23 cycles for every header (``LatencyTest``, ``make test``)
   * - Throughput without updates
     - 1 header per cycle
     - 1.000 (``ThroughputIdleTest``), also with the scrubber at its
       fastest interval (``ScrubThroughputIdleTest``)
   * - Throughput with back-to-back updates
     - At least 2/3 header per cycle
     - 0.984 (``ThroughputUpdatesTest``, ``ScrubThroughputUpdatesTest``),
       0.936 with denser batches, where 6.4 % of the cycles with a header
       waiting went to maintenance slots and no four cycles held more than
       one (``MaintenanceShareTest``)
   * - Insert or delete landing time under full load
     - At most 1,200 cycles
     - 418 cycles worst (``LandingTimeTest``), 348 with the scrubber running
       (``ScrubLandingTimeTest``), 689 for a wildcard insert over 30
       colliding committed vectors (``collision_landing_after_commit`` in
       ``test_engine.py``)
   * - Commit drain and resynchronization
     - At most 330 cycles
     - At most 168 cycles from the push (``CommitTimeTest``)
   * - Clock
     - 450 MHz on ASAP7
     - See ``doc/timing.rst``. The port range encoder now meets the clock
       (354.8 ps of slack). The 12-tile resolver did not finish synthesis
       (the run was stopped for memory), so ``make synth`` does not
       complete and the full design is not timed.

3 Features Not Yet Built
========================

The features in the following table are specified but not yet built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Exact budget rule, partial purge, slot tracking by stage enable,
       profiles with check bits
     - Not in this build. The engine refuses by the stricter count above,
       purges all or nothing and tracks slots by a count of cycles.
   * - Engine split
     - ``dacl_update_engine.sv`` (about 1,770 lines) and
       ``dacl_update_lane.sv`` are past the split limit of the house style.
   * - Engine re-read after an L and E rebuild
     - The tile rebuilds an E word from L and holds ``repair_busy``, but the
       engine does not read the word again, so it refuses the command with
       ``UNCORRECTABLE``.
   * - Lane metadata scrub and rebuild
     - Not built. The scrubber's engine walk is left out, and after an
       uncorrectable metadata word commands on that tile return
       ``UNCORRECTABLE`` until reset.
   * - Scrubber tile walk
     - The tiles have their scrub port (tested in ``test_tile.py``), but the
       scrubber's tile walk is not connected, because the pass length with
       it is neither specified nor measured. ``SCRUB_CONTROL.WALKS`` reads
       0b01110, chunk tables and vector memories are not scrubbed, and the
       starvation guard has no walk that asks for a slot.
   * - Full-design synthesis
     - ``make synth`` does not complete (section 2). The 64-entry TCAM and
       the update engine have not been timed.
   * - Coverage and layout targets
     - ``make coverage`` and ``make pnr`` do not exist yet.
   * - CI duration
     - Not within the aim of half an hour. In a run of ``bash .ci/run`` on
       an 8-core machine that was also running synthesis, ``make test``
       alone took 64 minutes, most of it in the 3-tile and 12-tile top-level
       builds and the engine testbench runs. That run stopped at ``make
       test`` on four failures that are mended since, so elaboration, formal
       and mutants were not timed in it. The duration on a 2-core machine
       has not been measured.
   * - Formal under load
     - The planted-bug checks of ``make formal`` end on SymbiYosys time-outs,
       which are wall-clock limits. On a machine loaded by other work two of
       them (``free_ignores_alloc``, ``count_keeps_old``) timed out before
       their expected failure, which fails the stage.

4 Weaknesses
============

The weaknesses in the following table were found by reasoning or by the
unit designers and are not covered by a failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - Even-weight upsets in flop records (stated limit)
     - Parity cannot see an even number of flipped bits in one record. Until
       the sweep reaches it such a record can give a wrong result without
       the error flag: up to 512 cycles for slot records (measured 543
       cycles of wrong results in ``SweepPeriodTest``), 515 for boundaries
       and 260 for the TCAM at 64 entries.
   * - Winner rule bits after the parity check
     - The winner's action column and counter generation are read from the
       lookup copy at p16, after the parity check at p12, so an upset in
       those four cycles is not flagged.
   * - Master rebuild needs an empty AND vector
     - An uncorrectable master slot record is rebuilt through the tile's
       minimum tree in a slot whose AND vector is empty in that tile.
       Traffic that matches in that tile on every cycle starves it.
   * - Stale bit of rebuilt records
     - The lookup copy has no stale bit, so an invalid master record rebuilt
       from it comes back stale, and a later delete of that slot completes
       as a stale delete instead of ``SLOT_EMPTY``.
   * - Master resync and engine
     - The slot-record master resync (65 cycles) relies on the engine not
       writing records before its own resync (about 130 cycles) ends. The
       checkers hold this as an assumption.
   * - Tile error counts
     - One report saturates at 63 errors, while up to 117 halves can fail in
       one cycle. When both kinds occur in one cycle the single logged
       address is that of the uncorrectable error.
   * - ``repair_busy`` and scrub drops
     - ``repair_busy`` is high whenever a chunk's repair logic is busy, not
       only while an E word is rebuilt. A tile scrub write-back is dropped
       for any engine write after the request was taken, which drops some
       safe write-backs. Each chunk remembers only its last poisoned word.
   * - L scrubs under saturated input
     - L reads of the scrubber need a slot without a header, so under
       saturated input they wait for engine slots or the starvation guard.
   * - Repeated error reports
     - A lookup or hit that reads an action or counter word between a scrub
       read and its write-back reports the same single-bit error again. An
       uncorrectable action word is counted on every scrub pass.
   * - Counter scrub of an uncorrectable column
     - The column is marked with the counts as read, which are unreliable.
   * - Flop-table repair drops
     - A boundary repair write-back is dropped by any edit of its list and a
       TCAM repair by any engine write. The record is found again, but the
       repair window grows.
   * - Uncorrectable boundary and TCAM reads by the engine
     - A boundary response is uncorrectable while any record of the shadow
       list is bad, which includes the four-cycle repair window of a single
       upset.
   * - Macro selection
     - The two RAM wrappers carry the same macro selection functions. A
       shared function would serve both.

5 Open Points in the Specification
==================================

The models take the readings in the following table where the
specification is silent.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reading of the models
   * - ``MALFORMED`` for a TCAM insert
     - Priority only. The port words of a TCAM rule are value and mask, so
       ``lo > hi`` does not apply.
   * - Stale slots and ``BOUNDARY_IN_USE``
     - A stale slot counts as a rule of the shadow bank, because its bits
       are still in the port chunk tables.
   * - Generation bits of the default rule in a read-and-clear completion
     - Both zero.
   * - Completion word 2 bits 8 and 9 and words 3 to 7 for commands other
       than read and clear
     - Not checked.
   * - Queue level at which a push is refused
     - 64, the level read just before the refused push.
   * - Order of a partial purge at the ports
     - The vector IDs that order a partial purge are not seen at the ports.
       The top-level model takes the vectors in the order of the first
       table entry that holds each. The engine testbench reads the IDs from
       the engine copy and gives the model that order.
   * - Repair window of flop tables
     - The top-level error tests allow 16 cycles. The unit designs state 4
       (boundaries), 5 (slot records) and 8 cycles (TCAM).
   * - A command whose queued image is uncorrectable
     - Its completion carries the pushed opcode and rule ID.

6 Not Yet Tested
================

A chunk-table word bad in both copies cannot be made through ``ERR_INJECT``,
because one injection reaches one copy, so that case of the L and E backup is
tested only in the tile unit testbench. The full-size tests other than
``FullSizeMergeTest`` run under ``make test-full``, outside CI.
