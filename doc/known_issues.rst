.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and open points
.. ===========================================================================

===========================
Driffield-ACL Known Issues
===========================

1 Failing Tests
===============

The tests in the following table fail and are kept in the suite. They are
marked as expected failures in pytest, so they do not stop ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Failure
     - Reason
   * - ``RandomBudgetTest`` (``dv/tests/test_top.py``, seed
       ``random_budget_dense``)
     - At command 110 a wildcard rule (priority 28) is inserted into tile 0
       slot 114. Chunk memory 1 of tile 0 holds 22 vectors in the active
       bank and 25 in the shadow bank, 46 distinct, and 46 after the insert,
       so ``DONE`` is expected. The block returns ``NO_VECTOR_SPACE`` and the
       later completions differ.
     - A lane refuses when the new vectors it needs exceed the free IDs at
       the command's start. That is stricter than the budget rule of the
       interface specification (section 7.3) when the command replaces
       vectors that only the shadow bank uses. It is never more permissive.

2 Targets
=========

No measured target is missed. The figures are printed by the top-level
tests of ``make test`` and by ``make synth-unit``, and are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
   * - Lookup latency
     - Fixed, at most 28 cycles
     - 23 cycles for every header (``LatencyTest``)
   * - Throughput without updates
     - 1 header per cycle
     - 1.000 (``ThroughputIdleTest``)
   * - Throughput with back-to-back updates
     - At least 2/3 header per cycle
     - 0.984 (``ThroughputUpdatesTest``)
   * - Insert or delete landing time under full load
     - At most 1,200 cycles
     - 418 cycles worst, an IPv6 insert (``LandingTimeTest``). The engine
       testbench measures 585 cycles for its worst IPv4 case.
   * - Commit drain and resynchronization
     - At most 330 cycles
     - At most 168 cycles from the push (``CommitTimeTest``)
   * - Clock
     - 450 MHz on ASAP7
     - Met by the seven lookup units timed alone before placement, with at
       least 679 ps of slack (``make synth-unit``, ``doc/timing.rst``). The
       port range encoder does not finish synthesis (ABC ran for over 45
       minutes), the resolver at 12 tiles and the TCAM at 64 entries are
       synthesized or estimated but not timed, and the update engine, the
       full design (``make synth``) and the layout (``make pnr`` does not
       exist yet) have not been run.

3 Features Not Yet Built
========================

The features in the following table are specified but not yet built.

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Background scrubber and its starvation guard
     - Not built. Single-bit errors are corrected in flight but not written
       back, except by the flop-table sweeps of the port range encoder and
       the TCAM.
   * - Backup read between the L and E copies of a chunk table
     - Not built. The engine reads only E. An uncorrectable E word is
       copied as decoded by the resync, and left as it was by a rewrite.
   * - Continuous decoding of flop records
     - Not built. Slot records, TCAM entries and boundaries are used by
       lookups without a check, so an upset is visible until a sweep finds
       it, and the slot records have no sweep yet.
   * - Partial purge
     - Not built. A purge over the budget leaves the slot stale as a whole.
   * - Correction of lane metadata
     - Not built. After an uncorrectable metadata word, commands on that
       tile return ``UNCORRECTABLE`` (or ``DONE_STALE`` for a delete) until
       reset.
   * - Coverage and layout targets
     - ``make coverage`` and ``make pnr`` do not exist yet. ``make formal``
       and ``make mutants`` run in CI. ``make synth-unit`` runs outside CI.
   * - CI duration
     - CI runs lint, test, elab, formal and mutants in about an hour on this
       machine, past the aims of ten minutes and half an hour. The
       top-level suite runs on one worker because its tests share a build.

4 Weaknesses
============

The weaknesses in the following table were found by reasoning or by the
unit designers and are not covered by a failing test.

.. list-table::
   :header-rows: 1

   * - Weakness
     - Effect
   * - Read-and-clear sequence number
     - The engine takes a maintenance slot as gone 46 cycles after its
       grant, because it does not see the stage enable. If the output is
       stalled longer, an earlier slot can carry the counter request and the
       completion's sequence number is then wrong.
   * - One error report per unit and cycle
     - Errors that coincide in one tile or unit are reported once, so the
       error counts can come out low.
   * - Macro selection
     - The two RAM wrappers carry the same macro selection functions. A
       shared function would serve both.
   * - Engine file size
     - ``dacl_update_engine.sv`` has about 1,770 lines, past the split limit
       of the house style.
   * - Uncorrectable boundary word
     - It cannot mark a header's result as an error, because the key carries
       no error flag. It shows in the error log and in the engine's response.
   * - Resolver size
     - At 12 tiles the slot records alone are 147,735 flops with
       asynchronous reset, and the resolver synthesizes to about 1.4 million
       cells, which makes full-size synthesis take hours.
   * - Counter write mask
     - One register drives the write mask of every counter macro (2,225
       pins). Fanout buffering meets timing, but the register is not
       duplicated.
   * - Tile candidate register
     - A vector compare or write that depends on a read must wait for that
       read's response. Only the tile checker assumes this, and nothing in
       the tile enforces it.

5 Open Points in the Specification
==================================

The model takes the readings in the following table where the
specification is silent.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading of the model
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

6 Not Yet Tested
================

Error injection and the error paths at the top level (error results,
``UNCORRECTABLE`` statuses, error logs and counts) have no top-level test
yet. Counter saturation, byte strobes and the read-during-write cases of
section 9 of the interface specification are tested only in the unit
testbenches. The signature-collision worst case of the landing time is not
tested. Builds of 1 and 12 tiles are linted and elaborated, and only the
five-rule test runs at 1 tile.
