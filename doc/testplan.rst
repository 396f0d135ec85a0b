.. ===========================================================================
.. testplan.rst : top-level verification plan and coverage map
.. ===========================================================================

=================================
Driffield-ACL Top-Level Test Plan
=================================

1 Testbench
===========

The top-level testbench drives ``dacl_top`` through its ports only and
checks every result and every completion against a transaction-level
reference model. The model (``dv/env/model.py``) is written from the
interface specification. It keeps the rule set of each bank as a rule list,
finds the winner by linear search (lowest priority, then lowest rule ID),
executes every command in queue order with the statuses of section 7.2 of
the specification, and computes the vector budget of section 7.3 from the
rule sets themselves.

The testbench is built from cocotb and pyuvm. Its components are listed in
the following table.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Function
   * - Header driver
     - ``dv/env/stream.py``
     - One header per beat, idle gaps per item, records the acceptance cycle
   * - Result monitor
     - ``dv/env/stream.py``
     - Takes results with random backpressure, records the cycle
   * - Host
     - ``dv/env/host.py``
     - AXI4-Lite register access (cocotbext-axi), staging, push, pop
   * - Scoreboard
     - ``dv/env/scoreboard.py``
     - Replays headers and commands in sequence order against the model
   * - Stimulus
     - ``dv/env/stimulus.py``
     - Random rules, command batches and headers aimed at live rules
   * - Cover points
     - ``dv/env/coverage.py``
     - cocotb-coverage points and crosses
   * - Expected header fields
     - ``dv/env/headers.py``
     - scapy builders and the reference dissector

The scoreboard orders its work by header sequence number. Headers below the
sequence number of a commit completion are classified under the old bank,
and headers below the sequence number of a read-and-clear completion are
counted before the counters are compared. The commit sequence number must
lie between the number of headers accepted before the push and the number
accepted when the completion was read. A reset closes one replay segment
and opens the next, in which the model starts from its reset state.

Every test runs under a cycle watchdog and fails with the name of the test
when it expires. Every wait for a completion, for initialization or for the
last result is bounded in cycles as well.

2 Checks
========

The checks applied to every test are given in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Check
   * - Result record
     - ``hit``, ``rule_id``, ``action``, ``epoch``, ``error`` and the
       reserved bits equal the model, for every accepted header
   * - Result count
     - One result per accepted header, none extra
   * - Completion
     - Valid bit, status, opcode, rule ID and epoch equal the model
   * - Commit completion
     - Sequence number within the bounds of section 1 and monotonic
   * - Read and clear
     - Both generation bits and both counter columns equal the model
   * - Other completions
     - Sequence number not above the headers accepted when read

3 Tests
=======

The tests are run by ``dv/tests/test_top.py`` (``make test``). The first
test is built with one tile, and every other test with three tiles and 16
TCAM entries. They are listed in the following table in order of priority.

.. list-table::
   :header-rows: 1

   * - Test
     - Feature
   * - ``FiveRuleTest``
     - The five-rule classifier of Table 1 of "An Impulse-C Hardware
       Accelerator for Packet Classification Based on Fine/Coarse Grain
       Optimization". The destination boundaries 20, 21, 22 and 31 are
       added, the rules are inserted in slots 1 to 5 with priorities 1 to
       5, and headers at both ends of 0.83.4.0/22 and just outside it are
       checked against winners worked out by hand, before and after the
       commit.
   * - ``RandomSeedAlder``, ``RandomSeedBirch``, ``RandomSeedCedar``
     - Random rule sets in tiles, IPv6 gangs and the TCAM, random command
       batches with commits under traffic, random output backpressure
       (25 %, 50 % and none)
   * - ``RandomBudgetTest``
     - Inserts and deletes crowded into one tile under traffic, so that
       ``NO_VECTOR_SPACE`` and ``DONE_STALE`` occur at random
   * - ``CommitUnderTrafficTest``
     - Commits against back-to-back headers. The headers on both sides of
       each commit sequence number carry the old and the new epoch.
   * - ``CommitsFasterThanDrainTest``
     - Six commits queued behind a stalled output, epochs 1 to 6 in order
   * - ``BoundarySplitTest``
     - A source boundary splits an interval used by rules in three tiles,
       removal refused while in use
   * - ``BoundaryListFullTest``
     - 127 destination boundaries, the next one refused with
       ``BOUNDARY_LIST_FULL``, rules and headers across the full list
   * - ``BudgetRefusalTest``
     - 63 host rules fill a chunk memory, the next distinct vector is
       refused with ``NO_VECTOR_SPACE`` and results do not change
   * - ``BudgetReuseTest``
     - Four wildcard inserts in one batch over 20 host rules, so vectors
       superseded inside the batch must not count
   * - ``BudgetChurnTest``
     - A wildcard inserted and deleted 24 times with a commit after each
       command, so freed vectors must return
   * - ``StaleDeleteTest``
     - A wildcard rule over 40 host rules is deleted with ``DONE_STALE``,
       leaves lookups at the commit and is purged later
   * - ``QueueOverflowTest``
     - A push into a full queue is refused, ``OVERFLOW`` is set, and a
       later commit is refused until the cause is cleared
   * - ``ResetTest``
     - Reset during traffic and during an IPv6 insert, then a push in the
       first cycle after the release, executed after initialization
   * - ``TileToGangTest``
     - Three IPv4 tiles move to an IPv6 gang and back under traffic,
       single-tile reassignment of a gang member refused
   * - ``Ipv6BeyondWindowTest``
     - IPv6 headers whose extension header or TCP header crosses byte 128
       get zero ports and are counted in ``STAT_TRUNC``
   * - ``RuleIdEdgesTest``
     - Rule IDs that name no slot, TCAM replacement through a free entry
       and ``TCAM_ENTRY_BUSY``
   * - ``CounterGenerationTest``
     - Counter generations and counts of a slot reused after a delete and
       after an assign-profile command
   * - ``LatencyTest``
     - Fixed lookup latency, equal to ``CONFIG`` and to the specified 23
       cycles
   * - ``ThroughputIdleTest``
     - One header per cycle with no update active
   * - ``ThroughputUpdatesTest``
     - Header rate with insert and delete commands back to back
   * - ``LandingTimeTest``
     - Cycles from the push to the completion interrupt for IPv4 and IPv6
       inserts and deletes under full lookup load
   * - ``CommitTimeTest``
     - Duration of ``STATUS.EPOCH_BUSY`` after a commit without output
       stall

The model itself is checked by ``dv/tests/test_model.py``, which holds
small cases worked out by hand (the five-rule winners, statuses in checking
order, the budget with the zero vector, stale deletes, counter generations)
and a brute-force count of the chunk vectors on one state of the dense
budget stream.
``dv/tests/test_scoreboard.py`` feeds the scoreboard short transcripts with
one planted fault each (wrong rule, action, epoch, error bit, reserved bit,
commit sequence number, counts, a missing result) and requires a mismatch
for every one.

4 Measured Targets
==================

The targets measured by the tests are given in the following table. The
figures are printed by the tests with the prefix ``MEASURED``.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Test
   * - Lookup latency, every header
     - 23 cycles as specified, at most 28
     - ``LatencyTest``
   * - Throughput without updates
     - 1 header per cycle
     - ``ThroughputIdleTest``
   * - Throughput with back-to-back updates
     - At least 2/3 header per cycle
     - ``ThroughputUpdatesTest``
   * - Insert or delete landing time
     - At most 1,200 cycles
     - ``LandingTimeTest``
   * - Commit drain and resync
     - At most 330 cycles
     - ``CommitTimeTest``

The landing time is counted from the cycle in which the write response of
``CMD_PUSH`` is seen to the rise of ``irq`` with only the completion cause
enabled. The commit time is sampled by back-to-back reads of ``STATUS``, so
it has the resolution of one register read.

5 Coverage
==========

The cover points are sampled by the scoreboard while it replays a test.
They are listed in the following table. Each test writes its database to
``coverage_<test>.xml`` in its build folder.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``top.command.opcode_x_status``
     - Every opcode against every status
   * - ``top.profile.profile_x_gang``
     - Profile (disabled, IPv4, IPv6) against the whole-gang bit, for
       executed profile commands
   * - ``top.header.kind_x_result``
     - IPv4, IPv6, fragments, truncated and non-IP headers against miss,
       tile hit and TCAM hit
   * - ``top.commit.under_traffic``
     - Commit with and without headers accepted while it was pending

6 Not Covered
=============

Error injection (``ERR_INJECT``), the error logs and the error result are
not exercised by these tests, so the uncorrectable paths of the update
engine, the counters and the flop tables are not checked at the top level.
The scrubber is not observed. Counter saturation is modelled but not
reached. Byte strobes on ``STAGING`` and ``IRQ_MASK`` and the register
read-during-write case of section 9 of the specification are not tested.

7 Error Tests
=============

7.1 Method
----------

The error tests (``dv/top/error_tests.py``, run by
``dv/tests/test_top_errors.py``) arm one injection through ``ERR_INJECT``,
make the block write the word that takes the flip, and check results,
statuses, the interrupt, the error logs and ``ERR_COUNTS`` through the ports
only. Every test runs traffic while the word is bad and after it is
repaired, and keeps a build of its own (``build/top_errors``), so that it
can run beside ``test_top.py``.

The error result is the default action of the header's epoch with
``hit = 0``, ``rule_id = 4095`` and ``error = 1``. The reference model
(``ErrorModel``) adds the following to the model of section 1:

* an action word written with an uncorrectable flip turns every hit on that
  rule into the error result until a modify action or insert writes a new
  word for it,
* a counter word marked uncorrectable makes the next read and clear of its
  rule return ``UNCORRECTABLE`` and clears it,
* a command whose image is uncorrectable in the command queue, or that the
  test marks as meeting an uncorrectable read, completes with
  ``UNCORRECTABLE`` and changes nothing, and a delete whose purge meets one
  leaves its slot stale with ``DONE_STALE``,
* error results and misses count against the default action in generation 0.

Which header meets a bad word depends on the word that took the flip, so
each test gives the scoreboard error windows. A window names a range of
header sequence numbers or acceptance cycles, the headers it applies to (for
example those that read one of the chunk-table words an insert wrote) and
whether those headers may or must get the error result. Outside every
window a result must equal the model exactly. A silent window stands for an
even-weight upset that the parity cannot see, and allows any result of the
header's epoch. ``dv/tests/test_error_scoreboard.py`` checks the windows,
the bad action word, the marked counter word and the refused command on
short transcripts, each with a planted fault that must be caught.

The register checks after a single-bit error are ``CORRECTABLE`` set, a
valid ``ERR_CORR_LOG`` naming the table, at least one corrected error
counted, nothing uncorrectable reported, and ``irq`` following the cause
through ``IRQ_MASK``. After a double-bit error the same holds for the
uncorrectable side, and nothing is reported as corrected.

7.2 Tests
---------

The rule used by most tests is exact in all 13 chunks of tile 0 (source
10.1.2.3, destination 20.4.5.6, ports 1000 and 2000 on their own intervals,
UDP, DSCP 46, ingress port 7), so its insert writes one chunk-table word and
one vector per chunk. Traffic mixes headers of that rule, headers that
share some of its chunk values, and hits and misses elsewhere. The tests
are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Table
     - Case
   * - ``ActionWordSingleTest``, ``ActionWordDoubleTest``
     - Action RAM
     - Single: data flip of the deny bit of an insert's action word. Double:
       check-bit flip, and hits get the error result until a modify action
       is committed.
   * - ``CounterSingleTest``, ``CounterDoubleTest``
     - Counters
     - Flip in the counter write of one hit (data bit 0 of the packet count
       for the single error), more hits, then read and clear. Double:
       ``UNCORRECTABLE``, then counts start again from zero.
   * - ``CommandQueueSingleTest``, ``CommandQueueDoubleTest``
     - Command queue
     - Flip in a pushed insert (data bit 0 of the opcode for the single
       error). Double: ``UNCORRECTABLE``, nothing changes, the same push
       again lands.
   * - ``CompletionQueueSingleTest``, ``CompletionQueueDoubleTest``
     - Completion queue
     - Flip in the insert's completion (data bit 0 of the status for the
       single error). Double: reported when read, and the insert has still
       taken effect.
   * - ``ChunkLookupSingleTest``, ``ChunkLookupDoubleTest``
     - Chunk table L
     - Flip in a word of the insert. Double: headers of the rule must get
       the error result after the commit, and headers reading the written
       words may, until a delete is committed.
   * - ``ChunkEngineSingleTest``, ``ChunkEngineDoubleTest``
     - Chunk table E
     - Flip in a word of the insert, then a commit, a second insert over the
       same words and a delete. Results and statuses must be exact.
   * - ``VectorSingleTest``, ``VectorDoubleTest``
     - Vector memory
     - Flip in a vector of the insert. Double: as for L, the delete returns
       ``DONE_STALE``, and a profile command clears the tile.
   * - ``VectorMidUpdateTest``
     - Vector memory
     - Uncorrectable vector read in the middle of an update under traffic.
       The insert over the bad vector is refused, the delete's purge leaves
       the slot stale, and a profile command clears the tile.
   * - ``LaneMetadataSingleTest``, ``LaneMetadataDoubleTest``
     - Lane metadata
     - Flip in a metadata word of the insert. Double: the next commands on
       the tile may be refused, and after two sweep periods they must
       succeed.
   * - ``SlotLookupSingleTest``
     - Slot records, lookup copy
     - Data flip in a shadow record, repaired before the commit, so every
       result is exact.
   * - ``SlotLookupCommitTest``
     - Slot records, lookup copy
     - Data flip in a record whose insert is committed at once under
       saturated input. Headers of the rule may get the error result over
       at most the repair window, and never a wrong result.
   * - ``SweepPeriodTest``
     - Slot records, lookup copy
     - Two-bit data flip committed at once. Headers of the rule may get any
       result until the sweep rewrites the record, which must happen within
       330 cycles of resynchronization and the 1,024-cycle sweep period
       after the commit completion.
   * - ``SlotMasterSingleTest``, ``SlotMasterDoubleTest``
     - Slot records, master copy
     - Flip in the master word of an insert, then a modify action, a
       delete and commits on that slot, all ``DONE``.
   * - ``TcamSingleTest``
     - TCAM entries
     - Flip in an inserted entry under saturated input with no update.
       Error results may appear, over at most the repair window.
   * - ``TcamDoubleTest``
     - TCAM entries
     - The parity cannot see a two-bit flip, so every header must get the
       error result from one sweep period after the insert until the entry
       is deleted, committed and inserted again.
   * - ``TcamValidBitTest``
     - TCAM entries
     - Data flip of bit 0 in the bank bits of a deny entry under saturated
       input. Its flow must get error results, over at most the repair
       window, then the deny.
   * - ``BoundarySingleTest``
     - Port boundaries
     - Flip in an added boundary under saturated input. The shadow record
       is repaired before the commit, so every result is exact.
   * - ``BoundaryDoubleTest``
     - Port boundaries
     - The commit follows one sweep period after the add. Every header must
       then get the error result until the boundary is removed and
       committed.
   * - ``ProfileSingleTest``, ``ProfileDoubleTest``
     - Tile profiles
     - Flip in a profile command. Double: every header must get the error
       result after the commit, until the profile is written again.
   * - ``DefaultActionSingleTest``, ``DefaultActionDoubleTest``
     - Default action
     - As for profiles, with a modify action of rule 4095. The action word
       of the error result is not checked while the default action is bad.
   * - ``ResyncInjectionTest``
     - Slot records, chunk tables
     - Single-bit injections armed right after each of five commits, so
       they land in the resync's writes. Rules of each batch must still hit
       after the next commits, and no uncorrectable error may be reported.
   * - ``ActionWordScrubTest``, ``ChunkLookupScrubTest``,
       ``VectorScrubTest``
     - Action RAM, chunk table L, vector memory
     - A single-bit error left in the word is found by two scrub passes at
       the fastest interval and corrected in place, so later lookups report
       no error.
   * - ``ScrubPassTest``
     - All walked tables
     - Three passes at the fastest interval without traffic, each within the
       pass length of the design specification.

7.3 Scrubber Targets
--------------------

The scrubber runs at its fastest interval (``SCRUB_CONTROL`` = 1) in the
tests of the following table. The figures are printed with the prefix
``MEASURED``. Those measured so far by ``make test`` at 3 tiles and 16 TCAM
entries are a pass of 6,280 cycles without traffic (``ScrubPassTest``),
1.000 header per cycle with no update (``ScrubThroughputIdleTest``), 0.984
header per cycle with updates back to back (``ScrubThroughputUpdatesTest``),
a worst landing time of 348 cycles (``ScrubLandingTimeTest``) and no cost of
the guard at 16 and 4 cycles, because no walk built in this release asks
for a slot (``ScrubGuardSixteenTest``, ``ScrubGuardFourTest``). ``SweepPeriodTest`` measured wrong results
of the upset record over 543 cycles, the last 468 cycles after the commit
completion.

.. list-table::
   :header-rows: 1

   * - Test
     - Limit
   * - ``ScrubThroughputIdleTest``
     - 1 header per cycle with no update
   * - ``ScrubThroughputUpdatesTest``
     - At least 2/3 header per cycle with insert and delete commands back
       to back
   * - ``ScrubLandingTimeTest``
     - Insert or delete landing within 1,200 cycles under full load, from
       the push to the completion interrupt
   * - ``ScrubGuardSixteenTest``, ``ScrubGuardFourTest``
     - Starvation guard at 16 and 4 cycles under saturated input with no
       update, costing at most one header in ``max(G, 4)`` cycles
   * - ``ScrubPassTest``
     - ``4 (2 (256 NumTiles + TcamEntries) + 2) + 3`` cycles per pass
       without traffic

7.4 Readings
------------

The interface specification does not yet state the points of the following
table. The tests take the readings given there.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading of the tests
   * - Address field of the error logs outside the tile tables
     - Not checked. For tables 0 to 2 it is checked against the chunk and
       value of the exact rule.
   * - Corrected errors counted per read or per word
     - At least one
   * - Vector or lane metadata word that takes the flip when one insert
       writes all 13 chunks of a tile
     - Any word the insert writes
   * - Bits reached by the flip mask in flop records
     - Mask 0x01 with ``DATA`` set reaches the valid bit of a TCAM entry's
       bank bits, and 0x03 changes a result of the slot record
   * - Completion of a command whose queued image is uncorrectable
     - ``UNCORRECTABLE`` with the pushed opcode and rule ID
   * - Completion record read while uncorrectable
     - Not compared
   * - Result of a hit while its counter word is uncorrectable
     - The normal result, since the counter does not feed the result
   * - Repair window of the flop tables
     - 16 cycles, read from the plan's few cycles
   * - Rebuild of an uncorrectable lane metadata word
     - Within two sweep periods
   * - Engine command over a poisoned boundary, TCAM entry or profile
     - ``DONE``, since the engine rewrites the record
