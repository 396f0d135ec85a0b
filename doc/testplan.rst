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
executes every command in queue order with the statuses of its section
7.2, and computes the vector budget of its section 7.3 from the rule sets
themselves.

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

The tests are run by ``dv/tests/test_top.py`` (``make test``), all with 16
TCAM entries. ``FiveRuleTest``, ``RandomSeedDogwood`` and
``InitDefaultCountTest`` are built with one tile, ``InitEndTest`` with one
and with three tiles, and every other test of the following table with
three tiles. The tests at full size are given in section 3.1. The tests are
listed in the following table in order of priority.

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
   * - ``RandomSeedDogwood``
     - Random rule sets and command batches in one tile and the TCAM under
       traffic, 30 % output backpressure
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
     - A wildcard rule over 40 host rules is deleted with ``DONE_STALE``
       twice in one batch, leaves lookups at the commit and is purged by a
       later delete, after which its slot takes a new rule. Every status is
       the model's
   * - ``QueueOverflowTest``
     - A push into a full queue is refused, ``OVERFLOW`` is set, and a
       later commit is refused until the cause is cleared
   * - ``ResetTest``
     - Reset during traffic and during an IPv6 insert, then a push in the
       first cycle after the release, executed after initialization
   * - ``InitEndTest``
     - Headers offered and an insert and a commit pushed from the first
       cycle after the release, over the random power-up state and again
       after a reset over committed rules and a default action other than
       0 in both banks. Every result must be the model's (a miss with the
       reset default action and no error, then hits on the pushed rule),
       and ``ERR_COUNTS`` must stay 0. The header input must become ready
       exactly in cycle ``N_init = 256 * NumTiles + TcamEntries + 1`` after
       the release (interface specification, section 5), and ``irq`` with
       only ``INIT_DONE`` enabled must not rise before cycle ``N_init + 1``.
       Four more resets each read one bit with its address handshake in
       the cycle before: ``STATUS.INIT_BUSY`` must read set in cycle
       ``N_init - 1`` and clear in ``N_init``, and ``IRQ_STATUS.INIT_DONE``
       clear in ``N_init`` and set in ``N_init + 1``. Run at 1 and 3 tiles
       with 16 TCAM entries in ``make test`` (header input ready and
       ``INIT_BUSY`` clear from cycles 273 and 785, ``INIT_DONE`` set from
       274 and 786) and at 12 tiles with 64 entries in ``make test-full``
       (3,137 and 3,138), and it passed at all three sizes.
   * - ``InitDefaultCountTest``
     - Misses offered, the scrubber enabled, and two reads of the default
       counters, a modify action of rule 4095 and a commit pushed within
       50 cycles of the release, at 1 tile. The commands must run in their
       order after initialization, each read must return exactly the misses
       accepted before it by sequence number, and the first scrub pass must
       end without an error
   * - ``TileToGangTest``
     - Three IPv4 tiles move to an IPv6 gang and back under traffic,
       single-tile reassignment of a gang member refused
   * - ``Ipv6BeyondWindowTest``
     - IPv6 headers whose extension header or TCP header crosses byte 128
       get zero ports and are counted in ``STAT_TRUNC``
   * - ``Ipv6NonFirstFragmentTest``, ``Ipv6NonFirstFragmentSecondTest``,
       ``Ipv6NonFirstFragmentVlanTest``, ``Ipv6NonFirstFragmentDataTest``
     - Non-first IPv6 fragments (offset 185, next header 60) with the
       fragment header first, after a hop-by-hop or destination options
       header, behind one and two VLAN tags, and followed by data that
       opens like another extension header. A TCAM entry on protocol 60,
       zero ports and the fragment flag must take every header, and
       ``STAT_TRUNC`` must stay 0
   * - ``RuleIdEdgesTest``
     - Rule IDs that name no slot, TCAM replacement through a free entry
       and ``TCAM_ENTRY_BUSY``
   * - ``CounterGenerationTest``
     - Counter generations and counts of a slot reused after a delete and
       after an assign-profile command
   * - ``SlotRewriteTest``
     - A committed rule in slot 5 takes hits while one batch deletes the
       slot and inserts a new rule into it, twice over. A read and clear
       before the commit and one after it must return the model's counts,
       so the second insert must not turn the shadow counter generation
       back onto the live rule's column (design review, R-18).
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
   * - ``TcamModifyTest``
     - Modify action on an IPv4 and an IPv6 TCAM rule, once or twice per
       batch, with read-and-clear between, under back-to-back traffic. Every
       result of a TCAM rule carries the action committed for its epoch.
   * - ``RegisterConcurrencyTest``
     - A write and a read of ``IRQ_MASK``, of a ``STAGING`` word and of
       ``STAT_NONIP`` taken in one cycle return the value before the write.
       A ``CPL_POP`` beside a ``COMPLETION`` read returns the record before
       the pop. An insert image is built in ``STAGING`` from byte and
       half-word writes and executed, ``IRQ_MASK`` takes byte lane 0 only,
       and ``STAT_NONIP``, ``CMD_PUSH`` and ``CPL_POP`` act on writes with
       a single strobe in another lane. ``ID``, ``CONFIG`` and ``VERSION``
       read their fixed values, and a write of ``VERSION`` taken in the
       cycle of its read is answered OKAY and changes none of them.
   * - ``MaintenanceShareTest``
     - Maintenance slots while the engine runs wide IPv4 rules over the 21
       distinct vectors of 20 host rules, wildcard inserts and purges,
       boundary splits, IPv6 inserts into a gang and commits, with a header
       offered every cycle
   * - ``MaintenanceShareDenseTest``
     - A wide rule loaded ahead of 60 host rules holds its bit in all 62
       vectors of a chunk memory. Each batch deletes it twice
       (``DONE_STALE`` by the partial purge) and inserts it again into the
       stale slot, two times over, and commits, three times in an IPv4 tile
       (the first batch with a port interval split) and three times over 60
       IPv6 host rules in a gang. Every delete and insert touches every
       vector. Loading the rules and the gang is not measured

``RandomBudgetTest`` runs 15 rounds in ``make test-full`` (section 3.3).
A round pushes a batch of 10 to 20 inserts and deletes into tile 0 with
a commit and sends 150 headers. The commands depend only on the seed, so
the round in which each status first occurs was found by running the
command stream through the model. The statuses are given in the following
table with their counts at 15 rounds.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Status
     - First in round
     - Count
   * - Insert
     - ``DONE``
     - 1
     - 119
   * - Insert
     - ``SLOT_OCCUPIED``
     - 1
     - 6
   * - Insert
     - ``NO_VECTOR_SPACE``
     - 13
     - 11
   * - Delete
     - ``DONE``
     - 2
     - 76
   * - Delete
     - ``SLOT_EMPTY``
     - 4
     - 9
   * - Delete
     - ``DONE_STALE``
     - 15
     - 1
   * - Commit
     - ``DONE``
     - 1
     - 15

Fewer than 15 rounds lose ``DONE_STALE``, and fewer than 13 lose
``NO_VECTOR_SPACE`` as well. Every commit of the test is sampled in the bin
``top.commit.under_traffic`` ``False``, because the 150 headers of a round
have been accepted before its batch reaches the commit.

The lengths of the ``RandomSeed`` tests were checked in the same way. Run
through the model, the command streams of ``RandomSeedAlder`` and
``RandomSeedBirch`` reach their last new status in round 9 of 10, that of
``RandomSeedCedar`` in round 5 of 6 and that of ``RandomSeedDogwood`` in
round 10 of 10. ``RandomSeedAlder`` keeps 10 rounds, because a 9-round run
with ``DACL_COVERAGE=1`` missed four line and branch points of
``dacl_prio_slice.sv``, ``dacl_update_decode.sv`` and
``dacl_update_tcam_cmd.sv``. The other three were not simulated at shorter
lengths and keep theirs. ``RandomSeedBirch`` runs in ``make test-full``
(section 3.3).

The model itself is checked by ``dv/tests/test_model.py``, which holds
small cases worked out by hand (the five-rule winners, statuses in checking
order, the budget with the zero vector, stale deletes, counter generations)
and a brute-force count of the chunk vectors on one state of the dense
budget stream.
``dv/tests/test_scoreboard.py`` feeds the scoreboard short transcripts with
one planted fault each (wrong rule, action, epoch, error bit, reserved bit,
commit sequence number, counts, a missing result) and requires a mismatch
for every one.

3.1 Full size
-------------

The tests of the following table are built with 12 tiles and 64 TCAM
entries (``dv/top/full_size_tests.py``). ``FullSizeMergeTest`` and
``FullSizeRandomSeedElm`` run in ``make test``, and the other three run in
``make test-full``, which is not part of CI. The same build serves
``ScrubPassTest`` of ``dv/tests/test_top_errors.py`` (section 9.3) and
``InitEndTest`` of ``dv/top/top_tests.py`` (section 3) in ``make
test-full``.

.. list-table::
   :header-rows: 1

   * - Test
     - Feature
   * - ``FullSizeMergeTest``
     - Rules of equal priority in six IPv4 tiles, two IPv6 gangs and five
       TCAM entries match one IPv4 and one IPv6 header. The winner of each
       family is deleted with a commit at a time under traffic until one
       TCAM rule is left, then a lower TCAM priority wins and a tile rule
       tying with it wins on rule ID. Every result is checked against the
       winner worked out for its epoch.
   * - ``FullSizeTcamTest``
     - 63 TCAM entries filled, ten rules replaced through the free entry
       under traffic (``SLOT_OCCUPIED`` and ``TCAM_ENTRY_BUSY`` on the old
       entry), then the 64th entry filled
   * - ``FullSizeGangMoveTest``
     - An IPv4 rule in each of the 12 tiles. Each gang moves to IPv6 in
       turn under traffic until no IPv4 tile is left, and back in another
       order, with gang-member commands refused.
   * - ``FullSizeRandomSeedElm``
     - Random batches over 12 tiles and 64 TCAM entries under traffic with
       20 % output backpressure. Gang 6 is IPv6 from the start, gang 3 moves
       to IPv6 in the first round and gang 6 back to IPv4 in the second.
   * - ``FullSizeRandomTest``
     - Random batches over 12 tiles and 64 TCAM entries under traffic with
       output backpressure. A scheduled gang move in every round makes each
       gang IPv6 at some point, all four at once, and moves each both ways.

The two random tests share their stimulus. After the first gangs are made
IPv6 and committed, warm-up batches of 10 to 16 random commands with a
commit are run without traffic. Each round then pushes a batch of 6 to 14
random commands with the scheduled whole-gang profile command at a random
place, a commit, and a further batch of 4 to 10 commands with a commit.
Meanwhile the round's headers, aimed at the rules of the planned shadow
bank, are sent with gaps of 0 to 2 cycles, followed by further aimed
headers one every 10 to 39 cycles until the round's commands have
completed, so that the commit of the move falls inside the traffic. The
random commands are inserts into tiles and the TCAM, deletes, action
modifications, added and removed boundaries, counter reads, and now and
then a commit or a whole-gang profile command. The scoreboard checks every
result and completion, and after its replay each test also requires the
following: a result checked for every accepted header and a completion for
every accepted push, at least one command of each of the kinds tile
insert, TCAM insert, delete, added boundary, removed boundary and commit
completed ``DONE`` by the model, and at least one IPv6 gang move whose
commit sequence number lies strictly inside the headers of its round. The
statuses and moves reached are printed with the prefix ``REACHED``.

``FullSizeRandomSeedElm`` runs one warm-up batch and two rounds of 150
headers. The command stream of its seed, run through the model with these
lengths, completes every required kind ``DONE``. What it reached in one
run on the 12-tile build of ``make coverage``, alone with
``DACL_COVERAGE=1``, is given in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Reached
   * - Headers, every result checked
     - 596
   * - Commands, every completion checked
     - 52
   * - Inserts into tiles
     - 10 IPv4 and 3 IPv6 ``DONE``, 1 ``SLOT_OCCUPIED``
   * - Inserts into the TCAM
     - 13 ``DONE``
   * - Deletes
     - 7 ``DONE``
   * - Added boundaries
     - 2 ``DONE``
   * - Removed boundaries
     - 1 ``DONE``, 1 ``BOUNDARY_ABSENT``
   * - Whole-gang profile commands
     - 4 ``DONE``
   * - Reads and clears
     - 3 ``DONE``
   * - Commits
     - 7 ``DONE``, 5 of them with headers accepted while pending
   * - Gang 3 to IPv6
     - Committed at header 263, within the round's headers 0 to 309
   * - Gang 6 to IPv4
     - Committed at header 563, within the round's headers 310 to 595
   * - Results
     - 71 IPv4 and 16 IPv6 tile hits, 60 TCAM hits, 449 misses
   * - Simulated cycles
     - 14,974
   * - CPU time
     - 132.1 s and 112.8 s in two runs

The CPU time is that of the simulator and its cocotb Python, taken with
``DACL_CPU_RECORD`` from ``DACL_COVERAGE=1 python3 -m pytest -p no:xdist
dv/tests/test_top.py -k FullSizeRandomSeedElm`` on the made build, on the
8-core machine at load averages of about 26 to 40.

``FullSizeRandomTest`` was run once in the same way. It checked 3,456
results and 233 completions in 67,309 cycles, every one of its eight
scheduled moves was committed inside the headers of its round, and it took
479.2 s of CPU time.

3.2 Reduced layout configurations
---------------------------------

Every unit that ``make pnr`` lays out at a reduced parameter, except the
TCAM, is tested at that value by ``dv/tests/test_reduced.py``, under the
pytest marker ``reduced``. The TCAM is laid out at 2 entries and tested at
16 and 64 entries only (``test_edge.py::test_tcam``). The unit testbenches
take the size from an environment variable, and their models follow it,
so each check of the full size is made at the reduced size as well. The
tests are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Test
     - Configuration
     - Cases
   * - ``test_prio_resolve_slots_16``
     - ``dacl_prio_resolve``, ``NumTiles=1``, ``SliceSlots=16``
     - The 15 resolver cases (``DACL_SLICE_SLOTS``), of which
       ``reports_of_tiles_and_engine_read_in_one_cycle`` needs three tiles
       and is skipped, so 14 pass
   * - ``test_host_regs_cmd_queue_words_16``
     - ``dacl_cmd_queue`` in the host harness, ``CmdQueueWords=16``
     - Every case of ``test_host_regs.py``. Command words above the 16
       stored ones are expected back as zero (``DACL_CMD_QUEUE_WORDS``).
   * - ``test_port_range_boundaries_11``
     - ``dacl_port_range``, ``ListBoundaries=11``
     - The 21 port range cases (``DACL_LIST_BOUNDARIES``)
   * - ``test_tile_vector_chunks_2``
     - ``dacl_tile`` in the tile harness, ``VectorChunks=2``
     - The 15 tile cases (``DACL_VECTOR_CHUNKS``)
   * - ``test_lane_proofs_ids_16``
     - ``dacl_update_lane``, ``LaneTiles=1``, ``LaneIds=16``
     - The three proofs of ``lane_vectors.sby`` at 16 IDs
       (``dv/formal/lane_vectors_16.sby``)
   * - ``test_lane_planted_bugs_ids_16``
     - The same lane
     - The four planted lane bugs of ``make formal``, each of which must
       fail its proof at 16 IDs

Directed cases that name a chunk or a record of the full size take a
stand-in at the reduced size, and build their lists only as long as their
edits leave room for. The full-size values are unchanged. The following
cases reach less at the reduced size:

* The port range sweep reads one record per cycle, so at 11 boundaries it
  passes the 48 records of the four lists every 48 cycles rather than 512.
  ``sweep_period`` upsets all 48 records and checks the finds against that
  period and order, and the latest against 51 cycles rather than 515.
  A request over an even-weight upset may likewise wait 51 cycles rather
  than 515, and ``even_upset_wait`` places at most 6 upsets in a list of
  12 records, where the full size goes up to 8.
* At 2 chunks, ``scrub_vectors`` scrubs one corrected chunk beside the
  uncorrectable one. Its resync part corrects both chunks of one vector in
  one scrub, so the write-back of several chunks is still reached.
* ``coincident_error_counts`` places the lookup, E read and vector errors
  in the same two chunks at 2 chunks.
* ``error_counts_above_report_limit`` requires the busiest cycle to count
  every source, one corrected L lookup in every chunk but one and four E
  halves in every chunk. That is 64 at full size, above the report limit of
  63, and 9 at 2 chunks, so the limit is exceeded at full size only.

The random vector programs of ``lookups_with_stalls_and_updates`` drop
every step with no operation in either chunk, because the harness, like
the engine, takes a step only when a chunk holds an operation. Such steps
are frequent at 2 chunks and did not occur at full size.

The lane has no unit testbench, so its proofs stand in for one. The engine
checker bound to the lane is not read by the proofs and is linted at 16 IDs
only. At 16 IDs the proofs need a lemma that every ID the lane holds stays
below its ID count (``a_ids_in_lane``). Without it the induction of
``fill`` failed on ``a_resolved_left`` from a state with an ID past the
lane.

The tests were run with ``python3 -m pytest -m reduced
dv/tests/test_reduced.py``, in parts. Every test passed with every case,
the three lane proofs took 53 s, 58 s and 100 s, and each of the four
planted lane bugs failed its proof. The resolver and port range tests were
run again with their new cases (section 3.5). The resolver passed 14 cases
and skipped the three-tile case, and the port range passed all 15. These
runs came before the later changes to the port range ``sweep_period``, the
resolver cases ``upset_repair_window`` and ``rebuild_under_matching_traffic``,
the host reset cases, the probe's position in every port range edit and the
four port range cases of even-weight upsets and edit positions (section
3.5). Of these, only the port range was run again at its reduced size,
``test_reduced.py::test_port_range_boundaries_11`` on the release sources,
and it passed all 21 cases. No run of the other changed cases at the
reduced sizes is recorded.

3.3 Length of the long top-level tests
--------------------------------------

The length of a long random or sweep test is set by what it reaches that
no other simulation reaches. This was measured on the 305 data files of
one complete ``make coverage`` run, one line and branch file per
simulation and one cover-point database per top-level simulation, with
``python3 dv/coverage/reach.py --data <folder>``. The script gives for each
test the design lines, branch points and cover-point bins that it reaches
and that the other files do not. Points are summed by source line and
column with the hierarchy dropped, as ``dv/coverage/report.py`` does, so a
point reached in one tile or one build counts for every instance and build.
With ``--leave-out`` a set of tests is counted as removed, which checks a
set of moves at once. The tests of the following table took the longest in
that run. Their wall times are those of the run on 8 cores, and the first
test of a build includes the build.

.. list-table::
   :header-rows: 1
   :widths: 22 9 14 30 25

   * - Test
     - Wall time (s)
     - Reached by no other test
     - What sets the length
     - Length
   * - ``RandomBudgetTest``
     - 1,734
     - Nothing
     - Random ``NO_VECTOR_SPACE`` and ``DONE_STALE``, both also reached in
       ``make test`` (below)
     - 15 rounds, moved to ``make test-full``
   * - ``FiveRuleTest``
     - 595, with the 1-tile build
     - Nothing
     - Directed, required in CI
     - Not changed
   * - ``MaintenanceShareDenseTest``
     - 480
     - Nothing
     - Measures the maintenance share, the busy share and the slot rate
       over six batches (section 4)
     - Not changed
   * - ``ScrubThroughputUpdatesTest``
     - 331
     - Nothing
     - Measures the scrub throughput target (section 9.3)
     - Not changed
   * - ``StalledCounterReadTest``
     - 323
     - Nothing
     - A sweep of the read-and-clear against a stalled output. No cover
       point records where a read falls among the hits in flight, so this
       reach was not measured.
     - Not changed
   * - ``ScrubPassTest``
     - 315
     - Nothing
     - Measures the scrub pass time (section 9.3)
     - Not changed
   * - ``PartialPurgeTest``
     - 307
     - Nothing
     - Directed, ends when both wildcards are purged
     - Not changed
   * - ``MaintenanceShareTest``
     - 303
     - Nothing
     - Measures the maintenance share (section 4)
     - Not changed
   * - ``BudgetChurnTest``
     - 295
     - Nothing
     - A leak of one vector a round must fill the 64-vector chunk memory
       (below)
     - Not changed, 24 rounds
   * - ``BoundaryListFullTest``
     - 238
     - 1 line (``dacl_update_bound_cmd.sv`` 151), 2 bins
       (``BOUNDARY_LIST_FULL``)
     - The list is full only after 127 boundaries
     - Not changed
   * - ``ThroughputUpdatesTest``
     - 193
     - Nothing
     - Measures the throughput with back-to-back updates (section 4)
     - Not changed
   * - ``RandomSeedBirch``
     - 183
     - Nothing
     - Random traffic and batches at 50 % output backpressure, the other
       three ``RandomSeed`` tests stay
     - 10 rounds, moved to ``make test-full``
   * - ``FullSizeMergeTest``
     - 2,062, with the 12-tile build
     - Nothing
     - Directed. Its ties across the 12-tile merge tree are not told apart
       from 3-tile ones, because points are summed without the hierarchy.
     - Not changed
   * - ``FullSizeRandomSeedElm``
     - 196
     - 1 branch (``dacl_update_bound_cmd.sv`` 387)
     - The random test at 12 tiles, required in CI (section 3.1)
     - Not changed

With ``RandomBudgetTest`` and ``RandomSeedBirch`` both counted as
removed, neither reaches a point or bin that the remaining simulations do
not reach, and ``dv/coverage/report.py`` on the run's data without the four
files of the two tests gave the same figures as on all of them:
1,789 of 1,842 lines, 1,453 of 1,510 branches and 102 of 209 bins. The
statuses that ``RandomBudgetTest`` reaches at random are reached in
``make test`` by ``BudgetRefusalTest``, ``PartialPurgeOrderTest`` and
``StaleSlotInsertTest`` (insert ``NO_VECTOR_SPACE``) and by eleven tests
including ``StaleDeleteTest``, ``PartialPurgeTest`` and
``MaintenanceShareDenseTest`` (delete ``DONE_STALE``). Neither test
measures a target. ``RandomBudgetTest`` took 316.8 s and
``RandomSeedBirch`` 121.8 s of CPU time (``DACL_CPU_RECORD``), run one after
the other with ``DACL_COVERAGE=1 python3 -m pytest -p no:xdist
dv/tests/test_top.py`` on the made 3-tile build at a load average of about
25, which is the CPU time that ``make test`` saves. The other tests of the
table keep their length, so they save nothing.

``BudgetChurnTest`` keeps its 24 rounds because its check is that freed
vectors return. Twenty host rules and the wildcard hold 42 of the 64
vectors of a chunk memory (``BudgetRefusalTest``). With one vector lost
in each round, the insert of round 24, the last, would need 65 vectors and
be refused with ``NO_VECTOR_SPACE`` where the model expects ``DONE``, so a
shorter run would not see a leak of that size.

3.4 Lane metadata testbench
---------------------------

``dv/tests/test_lane_meta.py`` runs ``dacl_update_lane_meta`` alone, with
its checker bound, at ``LaneTiles=4`` and ``LaneIds=64``, which is the lane
of a full-size gang position. The engine testbench holds one tile per lane,
so only this testbench makes a scrub step read more than one word. The
testbench (``dv/lane_meta/``) drives the unit's ports and compares every
load and step answer with a word model written from section 11 of
``doc/microarchitecture.rst``. Errors are placed with the injection port
in a write-back, and each case is one pytest test on a shared build. The
cases are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - ``init_and_round_trip``
     - After initialization every tile loads ID 0 at a count of 256 in
       both banks and zero elsewhere. Random write-backs of every tile,
       twice over, load back unchanged, each load answering the 32 pairs
       in order in consecutive cycles, with no error reported.
   * - ``step_time``
     - A step of an idle lane answers exactly ``2 L + 1`` = 9 cycles after
       its start, with steps back to back, clean and with one single-bit
       word in each tile in turn or in all four. The second step of the
       ID finds nothing.
   * - ``step_counts``
     - Single-bit words in tiles 0 and 2 and uncorrectable words in tiles
       1 and 3 of one ID pair. Each step answers 2 corrected and 2
       uncorrectable for both IDs, then 0 and 2. Tile 1 is offered for a
       rebuild, then tile 3 after the rebuild write of tile 1. The first
       offer of tile 3 is dropped and the next step offers it again, and
       the rebuilt words load back.
   * - ``steps_meet_sequences``
     - A step of an ID with errors in tiles 1 to 3 started 1 cycle before,
       with, and 1, 2, 4 and 7 cycles after a load or write-back of tile 0
       or a resync. The sequence's busy cycles and load answers must equal
       those of its run without a step, the loaded and written words those
       of the model, and the counts the step's own words. After a resync
       only the uncorrectable count is fixed, because the order of the
       resync's and the step's reads of one word is not.
   * - ``correction_meets_writeback``
     - A write-back of tile 3 started 3 to 11 cycles after a step of an ID
       with a single-bit word in tiles 0 and 3, for pairs 0, 13 and 30. The
       written words must load back and a second step must find nothing.
   * - ``injection_takes_next_word``
     - An injection request raised before a write-back and one raised in
       the cycle of its last word must each flip exactly one word (pair 0
       and pair 31) and be answered once, in the cycle of that write.

The documents do not give the time of a step that meets a sequence. In
the runs a step that met a load or write-back answered 34 to 41 cycles
after its start and one that met a resync 132 to 139 cycles after it, and
the cases only require the answer within their watchdog of 400 cycles.
The documents also do not give the cycle in which a write-back writes each
pair. The placement raises the injection in the cycle ``p + 1`` cycles
after the strobe for pair ``p``, and the steps and loads that find each
flip check it. The injection request is driven as the register block
drives it, changed only just after a rising edge and dropped after the
edge that ends the cycle of ``inject_done``, because the unit answers done
in the cycle of the write it flips.

The testbench was measured with ``/usr/bin/time -v python3 -m pytest -n 2
dv/tests/test_lane_meta.py`` with the compiler cache disabled, twice on the
shared 8-core machine. The build took 24.0 s and 31.3 s of CPU time (under
0.5 s of it conversion), the six cases 6.3 s and 8.0 s of simulator time
together, and the whole run 32.5 s and 41.8 s. With ``DACL_COVERAGE=1`` the
build took 37.6 s and the whole run 46.2 s.

3.5 Unit cases of the registers and flop tables
-----------------------------------------------

The unit cases of the following table check register access across a
reset, the repair, sweep and rebuild of the flop tables against the figures
of the specification, the resolver reports that meet in one cycle, the
restore of a short boundary list, and engine requests on boundary lists
with even-weight upsets or with an edit position that the list does not
give. The host cases run in
``test_host.py::test_host_regs_sim``, the resolver cases in
``test_tile.py::test_prio_resolve`` at 6 tiles, the port range cases in
``test_edge.py::test_port_range`` at 127 boundaries and the TCAM cases in
``test_edge.py::test_tcam`` at 64 and 16 entries, all in ``make test``. The
host, resolver and port range cases run again at the reduced sizes of
section 3.2 in ``make test-full``. Below, ``t`` is the cycle in which an
upset appears, which for a flip written into the flops is the cycle of the
write.

Every add and removal that the port range testbench sends carries in
``value_hi`` the position that its model gives for the value, as
``dacl_update_bound_cmd`` sends the position of its probe. This holds for
the edits beside the header stream as well. The model expects an edit whose
``value_hi`` names another position to be answered ``uncorrectable`` and to
change no record. The answer of a refused edit is compared on its
``valid`` and ``uncorrectable`` bits only, because the documents do not
define its other fields.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Checks
   * - ``test_reset_values`` (host)
     - Among the other reset values, ``VERSION`` reads 0x00010000 (major
       1, minor 0). A write of all ones to it is ignored with OKAY.
   * - ``test_read_first_cycle_after_reset`` (host)
     - Reads of ``VERSION`` and ``ID`` whose address is held on the bus
       through a reset are not taken before the release and return the
       register values. Two writes of ``VERSION`` are ignored with OKAY,
       and ``CONFIG`` and ``STATUS`` keep their values.
   * - ``test_read_waiting_at_release`` (host)
     - A read of ``VERSION`` waiting at the release has its address
       handshake in cycle 1 after it, where the AXI4-Lite ready outputs
       rise (interface specification, section 5), and returns 0x00010000.
   * - ``test_push_first_cycle_after_reset`` (host)
     - A write of ``STAGING`` whose address and data are held on the bus
       through a reset must likewise have its handshake in cycle 1 after
       the release and be answered OKAY. A push right after it, while
       initialization runs, must be queued and pop the staged image. The
       three cases held through a reset share one driver, which also
       requires the ready outputs of the offered channels and the response
       to stay low before the release.
   * - ``upset_every_record`` (port range)
     - A single-bit upset in each of the 512 records in turn, under a header
       every cycle. Every IPv4 and IPv6 header of the record's bank must get
       the error result from cycle ``t`` until the correction and no other
       header may, one corrected error must be reported, and the record
       must be corrected by the start of cycle ``t + 4``. The case prints
       the earliest and latest correction cycle.
   * - ``sweep_period`` (port range)
     - Even-weight upsets in all 512 records at once, at a random phase of
       the sweep and under a header every cycle. Every record must be
       reported uncorrectable exactly once and the finds must follow the
       sweep order, one record a cycle. Every IPv4 and IPv6 header of a bank
       must get the error result from the first find in that bank on, and
       none before it. The upsets meet the sweep at every phase, so the
       latest find is the worst case, and it must come within 515 cycles.
   * - ``upset_every_entry`` (TCAM)
     - A single-bit upset in the content and in the bits of each bank of
       every entry in turn, valid or not, under a header every cycle. The
       headers that depend on the record (for the content, those of the
       banks in which the entry is valid) must get the error result until
       the correction and no others, one corrected error must be reported,
       and the record must be corrected by the start of cycle ``t + 8``.
       The case prints the earliest and latest correction cycle and the
       number of upsets at each.
   * - ``sweep_period`` (TCAM)
     - In a first round, even-weight upsets in four entries at once must
       each be found once within ``4 x TcamEntries + 4`` cycles, spaced four
       cycles per entry in the sweep order. From these finds the case works
       out the cycle in which the sweep reports each other entry, and in a
       second round it upsets fresh entries 0 to 7 cycles ahead of that
       cycle, each offset in the content and in the bits of both banks, as
       far as the fresh entries go. Each upset must be found once, at its
       offset or one sweep pass later, and every offset that waits a pass
       must be smaller than every offset that does not. The latest find of
       both rounds must come within ``4 x TcamEntries + 4`` cycles (260 at 64
       entries and 68 at 16).
   * - ``upset_repair_window`` (resolver)
     - Twelve single-bit upsets of lookup records. Each must be rewritten by
       the start of cycle ``t + 5`` and reported once as a corrected error of
       table 12, unless an engine write or a resync replaced the record
       first, or in the reduced slice a sweep rewrite (a weakness listed in
       section 4 of ``doc/known_issues.rst``). Four single-bit
       master upsets must each be reported once as corrected within
       ``4 x SliceSlots`` cycles and written back, so that a later read of
       the record reports nothing.
   * - ``rebuild_under_matching_traffic`` (resolver)
     - Five double-bit master upsets, with a header offered every cycle that
       matches in every tile and the pipeline enable low in 20 % of the
       cycles. From the first cycle of each rebuild to the edge that writes
       the master word, at most 32 enabled cycles may pass. The written word
       must decode clean to the record (stale when the record is invalid),
       the rebuild must be reported as one corrected error, take at least
       one maintenance slot and report nothing uncorrectable, and the
       record must read back. The case prints the enabled cycles and the
       cycles from the write to the report.
   * - ``sweep_and_rebuild_reports_in_one_cycle`` (resolver)
     - Double-bit master upsets in two records of one tile, placed so that
       the sweep finds the second while the first is rebuilt. The report
       of that cycle must count one corrected error naming the rebuilt
       record and one uncorrectable error naming the second, and the
       second must be rebuilt on a later pass as one corrected error. Three
       trials.
   * - ``repair_and_rebuild_reports_in_one_cycle`` (resolver)
     - A lookup repair of one record in the cycle of the master rebuild of
       another in the same tile. The report must count two corrected
       errors and name the repaired lookup record, and nothing
       uncorrectable. Three trials.
   * - ``reports_of_tiles_and_engine_read_in_one_cycle`` (resolver)
     - Rebuilds in two tiles, a sweep report of a second record in the
       higher one and an engine read of a single-bit upset in a third
       tile, all reported in one cycle. The report must count three
       corrected errors naming the engine read and one uncorrectable error
       naming the higher tile's second record. Without the engine read the
       corrected log must name the lower tile. Skipped below 3 tiles.
   * - ``restore_past_list`` (port range)
     - A count record poisoned by a removal is restored with counts past
       the end of the list, which must be refused as uncorrectable, and
       restores at positions past the count record must answer present.
       Neither may change a record or clear the mark, and headers of the
       bank must keep the error result until the right count is restored.
       At 127 boundaries the 7-bit count field cannot pass the list and no
       position lies past the count record, so the case instead requires
       the largest count, 127, to be refused as out of order. At 11
       boundaries the counts 12, 15, 16, 64 and 127 are refused and the
       positions 12, 15, 16 and 127 answer present.
   * - ``request_restores_unwritten_upset`` (port range)
     - A two-bit upset, the first bit a data bit, in one shadow record not
       written since the resync, placed in a boundary, the count or an
       unused record. A probe, a translation, an add, a removal and a
       restore are sent on each field, 0 or 1 cycles after the upset, with
       a value that depends on the upset record where the list allows (60
       cases). Each request must wait and be answered as from the clean
       list, and the record must be restored from the other bank and
       reported once as corrected. Two restores of a marked record whose
       unwritten neighbour below is upset, where two data bits allow it to
       a raw value above the restored one, must wait, clear the mark and
       report the neighbour once as corrected. An add of 3500 and a
       translation of ports 0 to 65535 over the list 1000, 2000, 3000, whose
       count a resync wrote with data bits 1:0 inverted, must wait and act
       on the restored count. The add must give the list 1000, 2000, 3000,
       3500.
   * - ``request_marks_written_upset`` (port range)
     - The same requests over a record written since the resync and upset
       in two bits (30 cases). The record is a boundary written by an add
       that takes a two-bit data injection, the count written by a removal
       that takes one, or the record left above the list by a removal. Each
       request must wait, and the record must be marked and reported once as
       uncorrectable. A probe, a translation, an add or a removal must then
       be answered ``uncorrectable`` with no record changed, and a restore
       of the record with its model value must complete and clear the mark.
       Two count restores on a list whose count was poisoned by a removal,
       with a boundary at or above the removed position upset in two bits,
       must wait, mark that boundary, answer out of order, and leave every
       record and the mark of the count as they were.
   * - ``edit_position_mismatch`` (port range)
     - An add or a removal on each field whose ``value_hi`` names the
       position one below or one above the one the list gives, or a random
       other position (12 cases), sent with an armed single-bit injection of
       a data or a check bit. It must be answered ``uncorrectable`` with no
       record changed, nothing reported and the injection not taken, and
       the injection, still armed, must not be taken in the next 4 cycles
       without an edit. The same edit with the right position must then
       take the injection into the added boundary or the count, and the
       flip must be reported once as corrected.
   * - ``even_upset_wait`` (port range)
     - A probe, a translation, an add or a removal on the source list with
       1, 2, 3, 4, 6 or 8 unwritten records upset in two bits, alone and
       with a single-bit upset in one record of each of the other three
       lists. Every request must wait, every upset must be reported once as
       corrected, and every record must follow the model. Seven probes then
       meet one unwritten two-bit upset that the sweep reads 3 cycles before
       to 3 cycles after the request, placed from the find of an upset in
       the active bank. Each must wait and report the record once as
       corrected. The case prints the cycles from each request to its
       answer.

The four cases of even-weight upsets and edit positions run every
combination to its end and then fail with the list of every combination
that failed. After a failed one a full sweep pass clears the upsets it
left. In ``even_upset_wait`` a request with ``n`` upset records in the four
lists must be answered no more than ``4n + 2`` cycles later than from a
clean list, within the bound of the interface specification (section 7.2).
The other three cases allow up to 515 cycles, the bound of a sweep find.

In ``make test`` (``test_edge.py::test_port_range``) the cases gave the
waits of the following table, in cycles from the request to the answer,
where a clean list answers after one cycle.

.. list-table::
   :header-rows: 1

   * - Upsets in the request's list
     - Alone
     - With one single-bit upset in each other list
   * - 1
     - 5
     - 13
   * - 2
     - 9
     - 17
   * - 3
     - 13
     - 20 to 21
   * - 4
     - 17
     - 25
   * - 6
     - 25
     - 27 to 33
   * - 8
     - 29 to 33
     - 41

One upset that the sweep reads from 3 cycles before to 3 cycles after the
request was answered after 4 to 6 cycles.

In ``make test`` the flop-table cases gave the following figures. Every
single-bit upset of a boundary record was corrected by the start of cycle
``t + 4`` and every one of a TCAM record by ``t + 3`` to ``t + 8`` (192
records at 64 entries, 48 at 16). The latest even-weight find came after
513 cycles for the boundaries, and for the TCAM after 258 cycles at 64
entries and 66 at 16, for an upset 2 cycles before the sweep would report
its entry. Each of the 12 lookup records was rewritten 5 cycles after its
upset, and each of the 5 master rebuilds wrote its word after 24 enabled
cycles.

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
   * - Maintenance slots with a header waiting
     - At most one in any four consecutive cycles
     - ``MaintenanceShareTest``, ``MaintenanceShareDenseTest``

The landing time is counted from the cycle in which the write response of
``CMD_PUSH`` is seen to the rise of ``irq`` with only the completion cause
enabled. The commit time is sampled by back-to-back reads of ``STATUS``, so
it has the resolution of one register read. The maintenance share is
sampled at the header port with the result output never stalled, where a
cycle with ``s_axis_hdr_tvalid`` high and ``s_axis_hdr_tready`` low is a
maintenance slot. The test prints the share of such cycles among those with
a header waiting and the largest count in four consecutive cycles. While a
batch runs, ``STATUS`` and ``QUEUE_LEVEL`` are read back to back, which gives
the share of cycles with ``ENGINE_BUSY`` set and the completion cycle of
each command. The test prints the cycles and maintenance slots of each kind
of command and the slots per busy cycle relative to the one-in-four rate,
which is 1 for an engine that stays in its vector phase.
``MaintenanceShareDenseTest`` requires the engine busy in 90 % of the
measured cycles and a relative slot rate of at least 0.5.

4.1 Length of the long cases
----------------------------

The length of a sweep or random case is the shortest that reaches every
line and branch, step answer and landing figure of its longer form. Two
lengths were compared with the coverage data of one simulation each, made
with ``DACL_COVERAGE=1 python3 -m pytest dv/tests/test_engine.py -k <case>``
on the instrumented engine build. The seed of the random initial state is
taken from the test name, so a length is only compared under the name of
its case. The cases are listed in the following table with the CPU time of
their simulation on the made build, from the records of
``DACL_CPU_RECORD``.

.. list-table::
   :header-rows: 1

   * - Case
     - Length
     - Reached by the longer form as well
     - CPU time (s)
   * - ``walk_step_meets_commit``
     - Commit raised 0 and 1 cycles after the step (in place of 0, 1, 2,
       3, 5 and 8)
     - 1,647 points. Offset 0 gives a step that waits for the commit and
       corrects nothing, every later offset a step that answers one
       corrected word within 3 cycles
     - 54
   * - ``rebuild_handover_gaps``
     - Gaps 0 to 11, shorter gaps not measured
     - Not measured
     - 183
   * - ``collision_landing_after_commit``
     - Signature constants read from 24 slots (in place of 60)
     - 1,567 points and the landing of 641 cycles
     - 221
   * - ``collision_landing_full_chunk``
     - Signature constants read from 24 slots (in place of 60)
     - 1,544 points, 62 of 62 referenced IDs colliding and the landing of
       1,087 cycles
     - 222
   * - ``test_prio_resolve``
     - Fifteen cases on one build, shorter lengths not measured
     - Not measured
     - 598 with the build, measured with the first twelve cases (``make
       coverage``)

The signature constants of ``collision_landing_after_commit`` and
``collision_landing_full_chunk`` are read by inserting and deleting an
exact rule in each slot of a pool, which takes most of their time. 24
constants still hold the constant of slot 255 as a sum of others, in both
cases.

The other long engine cases are directed, so their length is set by the
state they must build (for example the 63 vectors of a purge over a full
chunk) and was not changed. Their CPU time on the made instrumented build,
with two cases at a time, is given by pytest ID in the following table,
with the points that each reaches and no other simulation of a CI run
reaches.

.. list-table::
   :header-rows: 1

   * - Case
     - CPU time (s)
     - Points reached by no other simulation
     - Target measured
   * - ``collision_landing_committed``
     - 170
     - None
     - Landing time
   * - ``commands-ipv6_gang_insert``
     - 27
     - None
     - None
   * - ``commands-landing_under_full_load``
     - 99
     - None
     - Landing time
   * - ``commands-lookups_follow_commit``
     - 24
     - None
     - None
   * - ``commands-budget_refusal_changes_nothing``
     - 86
     - One (``dacl_update_cmd.sv`` line 612)
     - None
   * - ``stale_wildcards``
     - 210
     - None
     - None
   * - ``commands-purge_landing_many_vectors``
     - 153
     - None
     - Landing time
   * - ``partial_purge_commits``
     - 150
     - None
     - None
   * - ``rebuild_handover_gaps``
     - 126
     - None
     - None
   * - ``stale_slot_insert``
     - 117
     - None
     - None
   * - ``walk_meets_command``
     - 137
     - None
     - Command timing with and without a step
   * - ``partial_purge_39``
     - 139
     - None
     - None

``collision_landing_full_chunk`` alone reaches six points, in
``dacl_update_lane.sv`` and ``dacl_update_lane_vector.sv``.
``stale_wildcards`` runs only in ``make test-full`` (``FULL_ONLY`` in
``dv/tests/test_engine.py``), because every point it reaches is also reached
by the cases left in ``make test`` and it measures no target. This saves its
210 s. ``partial_purge_39``, ``partial_purge_commits``, ``stale_slot_insert``
and ``commands-lookups_follow_commit`` meet the same rule, checked together
with ``stale_wildcards`` (no point is lost when all five leave), but they
stay in ``make test``, because they run with the lane twins of the update
lane proofs, which stand in for a unit testbench of the lane.
The sweeps of ``walk_meets_command`` (offsets 0 to 24) and
``rebuild_handover_gaps`` (gaps 0 to 11) were not shortened, because no
shorter length was measured.

5 Coverage
==========

5.1 Cover Points
----------------

The cover points are sampled by the scoreboard while it replays a test.
They are listed in the following table. Each top-level test writes its
database to ``coverage_<test>.xml`` in its build folder, and under ``make
coverage`` to the data folder of section 5.2.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - ``top.command.opcode_x_status``
     - Every opcode (1 to 9) against every status (0 to 15)
   * - ``top.profile.profile_x_gang``
     - Profile (disabled, IPv4, IPv6) against the whole-gang bit, for
       executed profile commands
   * - ``top.header.kind_x_result``
     - IPv4, IPv6, fragments, truncated and non-IP headers against miss,
       tile hit and TCAM hit
   * - ``top.commit.under_traffic``
     - Commit with and without headers accepted while it was pending

Bins that no correct design can reach are listed in the following table
with their reasons, taken from section 7.2 of the interface specification.
Every command can also return ``UNCORRECTABLE`` for an image that is
uncorrectable in the command queue, so that status is reachable for every
opcode. The bins of the command cross are written as (opcode, status code),
with the codes of section 8 of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Cover point
     - Unreachable bins
     - Reason
   * - ``top.command.opcode_x_status``
     - ``(1, 1)`` ``(1, 3)`` ``(1, 6)`` ``(1, 7)`` ``(1, 8)`` ``(1, 9)``
       ``(1, 11)`` ``(1, 15)``
     - An insert never returns a delete, boundary or profile status.
   * - ``top.command.opcode_x_status``
     - ``(2, 2)`` ``(2, 4)`` ``(2, 5)`` ``(2, 6)`` ``(2, 7)`` ``(2, 8)``
       ``(2, 9)`` ``(2, 10)`` ``(2, 11)`` ``(2, 12)`` ``(2, 15)``
     - A delete returns only ``DONE``, ``DONE_STALE``, ``SLOT_EMPTY``,
       ``UNCORRECTABLE`` and ``MALFORMED``. A purge over the budget ends
       stale and never with ``NO_VECTOR_SPACE``.
   * - ``top.command.opcode_x_status``
     - ``(3, 1)`` ``(3, 2)`` ``(3, 4)`` ``(3, 5)`` ``(3, 6)`` ``(3, 7)``
       ``(3, 8)`` ``(3, 9)`` ``(3, 10)`` ``(3, 11)`` ``(3, 12)`` ``(3, 15)``
     - A modify action returns only ``DONE``, ``SLOT_EMPTY``,
       ``UNCORRECTABLE`` and ``MALFORMED``.
   * - ``top.command.opcode_x_status``
     - ``(4, 1)`` ``(4, 2)`` ``(4, 3)`` ``(4, 4)`` ``(4, 5)`` ``(4, 8)``
       ``(4, 9)`` ``(4, 10)`` ``(4, 11)`` ``(4, 12)`` ``(4, 15)``
     - An added boundary duplicates the entry of the split interval, so no
       vector changes. It returns only ``DONE``, ``BOUNDARY_PRESENT``,
       ``BOUNDARY_LIST_FULL``, ``UNCORRECTABLE`` and ``MALFORMED``.
   * - ``top.command.opcode_x_status``
     - ``(5, 1)`` ``(5, 2)`` ``(5, 3)`` ``(5, 4)`` ``(5, 5)`` ``(5, 6)``
       ``(5, 7)`` ``(5, 10)`` ``(5, 11)`` ``(5, 12)`` ``(5, 14)`` ``(5,
       15)``
     - A removal returns only ``DONE``, ``BOUNDARY_ABSENT``,
       ``BOUNDARY_IN_USE`` and ``UNCORRECTABLE``. Value 0 is never a
       boundary, so it gets ``BOUNDARY_ABSENT`` and not ``MALFORMED``.
   * - ``top.command.opcode_x_status``
     - ``(6, 1)`` ``(6, 2)`` ``(6, 3)`` ``(6, 4)`` ``(6, 5)`` ``(6, 6)``
       ``(6, 7)`` ``(6, 8)`` ``(6, 9)`` ``(6, 10)`` ``(6, 12)`` ``(6, 15)``
     - A profile command returns only ``DONE``, ``GANG_NOT_ALIGNED``,
       ``UNCORRECTABLE`` and ``MALFORMED``.
   * - ``top.command.opcode_x_status``
     - ``(7, 1)`` ``(7, 2)`` ``(7, 3)`` ``(7, 4)`` ``(7, 5)`` ``(7, 6)``
       ``(7, 7)`` ``(7, 8)`` ``(7, 9)`` ``(7, 10)`` ``(7, 11)`` ``(7, 12)``
       ``(7, 14)`` ``(7, 15)``
     - A commit always returns ``DONE``, and ``UNCORRECTABLE`` only when its
       image is uncorrectable in the command queue.
   * - ``top.command.opcode_x_status``
     - ``(8, 1)`` ``(8, 2)`` ``(8, 3)`` ``(8, 4)`` ``(8, 5)`` ``(8, 6)``
       ``(8, 7)`` ``(8, 8)`` ``(8, 9)`` ``(8, 10)`` ``(8, 11)`` ``(8, 12)``
       ``(8, 15)``
     - A read and clear returns only ``DONE``, ``UNCORRECTABLE`` and
       ``MALFORMED``.
   * - ``top.command.opcode_x_status``
     - ``(9, 1)`` ``(9, 2)`` ``(9, 3)`` ``(9, 4)`` ``(9, 5)`` ``(9, 6)``
       ``(9, 8)`` ``(9, 9)`` ``(9, 10)`` ``(9, 11)`` ``(9, 12)``
     - A restore boundary returns only ``DONE``, ``BOUNDARY_PRESENT``,
       ``UNCORRECTABLE``, ``MALFORMED`` and ``OUT_OF_ORDER``.
   * - ``top.profile.profile_x_gang``
     - ``(2, False)``
     - An IPv6 profile without the whole-gang bit returns
       ``GANG_NOT_ALIGNED``, and only executed profile commands are sampled.
   * - ``top.header.kind_x_result``
     - ``('non_ip', 'tile')`` ``('non_ip', 'tcam')``
     - A non-IP header matches no rule.

5.2 RTL Line and Branch Coverage
--------------------------------

``make coverage`` runs the tests of ``make test`` with every simulation
build made with Verilator's ``--coverage-line`` (``DACL_COVERAGE=1``).
Verilator counts each block of statements that executes, reported per
source line, and each arm of an ``if``, a ``case`` and a conditional
operator, reported as branches. The builds use the folders of ``make
test`` and are rebuilt when the mode changes. Each simulation writes its
counts, and a top-level test also its cover-point database, to
``build/coverage/data`` under a name made from the pytest test, the worker
process and a count, so that no two simulations share a file.

``dv/coverage/report.py`` then merges the counts with ``verilator_coverage``.
Every instance of a unit and every build has points of its own, and sources
are named relative to their build folder, so the script sums the counts of
each source point (file, line and column) over instances and builds and
writes one lcov record per file. A point counts as covered when any
instance in any build reached it, and the totals do not depend on which
builds ran. A line that holds only branch points takes the sum of their
counts. The excluded files are removed, and ``lcov --list`` and ``lcov
--summary`` give the figures of each file of ``rtl/`` and the totals. The
cover-point databases of the top-level tests are merged with
cocotb-coverage, and each cover point is printed with every bin that no
test hit. Bins marked unreachable in section 5.1 are counted apart and
read from that table. The merged files are kept in
``build/coverage/report``.

The targets apply to the totals over ``rtl/`` and are given in the
following table with the row of the targets table of
``doc/known_issues.rst`` that lists a miss.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Row that lists a miss
   * - RTL lines
     - At least 90 %
     - RTL line coverage
   * - RTL branches
     - At least 90 %
     - RTL branch coverage

``make coverage`` fails when a test fails (an expected failure excepted,
as in ``make test``), when no count file or no cover-point database is
found, when a line of the lcov output does not parse, when a file outside
``rtl/`` is neither design nor excluded, or when a total is below its
target and its row is missing. It also fails when a bin of a cover point
is missed and not marked unreachable in section 5.1, when a bin marked
unreachable is hit, and when that table names a bin that no cover point
has or a row that does not parse.

5.3 Exclusions
--------------

The files left out of the figures are listed with their reasons in
``dv/coverage/exclusions.txt`` and in the following table. No region of a
design file is excluded.

.. list-table::
   :header-rows: 1

   * - Files
     - Reason
   * - ``rtl/*_checker.sv``
     - Bound assertion checkers, not design
   * - ``rtl/asap7/*``
     - Behavioural models of the ASAP7 memory macros
   * - ``dv/*``
     - Testbench harnesses, probes and the macro selection file

5.4 Measured Coverage
---------------------

The figures of the following table come from the tests of ``make
coverage`` in the run of ``bash .ci/run`` on all cores of section 7.3 on
commit 124ba37, in which 276 tests passed, reported by
``dv/coverage/report.py``. A test that fails writes no coverage data.
Verilator gives points only to procedural code, so a continuous assignment
has no line of its own in these figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - RTL lines
     - 97.12 % (1,820 of 1,874)
     - 90 %
   * - RTL branches
     - 95.93 % (1,485 of 1,548)
     - 90 %
   * - Cover-point bins
     - Every one of the 102 bins not marked unreachable (107 of the 209
       bins are marked unreachable in section 5.1)
     - Every bin not marked unreachable in section 5.1

The lowest files are the SECDED encoder and decoder, the two RAM wrappers
(simulation takes the behavioural memory and never the macro arrangements)
and the scrubber. The low SECDED figures have not been explained.

The instrumentation was timed on ``test_ingress.py`` with the compiler
cache turned off. The build took 36.4 s of CPU time against 35.7 s for a
plain build, and the run 11.2 s against 8.4 s, about a third more.

6 Not Covered
=============

The tests of section 3 inject no error. Error injection (``ERR_INJECT``),
the error logs, ``ERR_COUNTS`` and the error result are checked at the top
level by the tests of section 9, on the 3-tile build of section 3.
``dv/top/error_tests.py`` injects single-bit and double-bit flips into each
of the 14 tables of ``ERR_INJECT`` and reaches the uncorrectable paths of
the update engine (for example ``VectorMidUpdateTest``,
``PurgeVectorDoubleTest`` and ``LaneMetadataRebuildTest``), the counters
(``CounterDoubleTest``) and the flop tables (``SweepPeriodTest``,
``TcamDoubleTest``, ``BoundaryDoubleTest`` and ``SlotMasterDoubleTest``).
The recovery of poisoned flop records, the chunk-table halves bad in both
copies and the commit and landing times across an E rebuild are checked by
the tests of section 9.5. The scrubber is observed at the top level by
``ScrubPassTest``, the scrub repair tests of section 9.2 and the tests of
section 9.3, and alone by its unit testbench (``test_scrubber`` in
``dv/tests/test_scrub.py``). The pass length is measured at one tile by
``test_scrubber_top`` in the same file, at 3 tiles by ``ScrubPassTest`` in
``make test``, and at 12 tiles by ``ScrubPassTest`` in ``make test-full``.

The error cases not reached at the top level are listed at the end of
section 9.5, and the paths that no test reaches in section 6 of
``doc/known_issues.rst``. The address field of the error logs is checked
only for the tables given in section 9.4.

Counter saturation is checked in the counter unit testbench
(``dv/edge/counters_tests.py``, tests ``saturation`` and
``saturation_corners``), which preloads counter words next to their limit.
The top level cannot reach it. A packet count saturates after 2^32 hits and
a byte count after at least 2^32 hits of 65,535 bytes, which is over four
billion cycles, and the top level has no port that writes a counter.

7 Run Time
==========

7.1 Stages and Worker Counts
----------------------------

CI runs ``bash .ci/run``, which installs the pinned tools and then runs the
five stages of the following table, each as one make target with a log of
its own under ``build/ci``. CI fails when any stage fails, and every stage
runs to its end. ``make coverage`` runs the tests of ``make test`` on
instrumented builds (section 5.2), so every test runs once in CI.

.. list-table::
   :header-rows: 1
   :widths: 14 26 24 36

   * - Stage
     - Command
     - Starts
     - Workers
   * - Formal
     - ``make formal``
     - First, normal class
     - ``$(nproc)`` SymbiYosys tasks at a time (``FORMAL_JOBS``)
   * - Coverage
     - ``chrt --idle 0 make coverage``
     - First, idle class
     - ``pytest -n $(nproc)``, and one pool of ``$(nproc)`` compile jobs
       shared by every simulation build
   * - Lint
     - ``make -j$(nproc) lint``
     - When formal ends
     - Verilator at 1, 3 and 12 tiles and one slang run of the three
       sizes, side by side
   * - Elaboration
     - ``make elab``
     - When lint ends
     - One Yosys run of the 1, 3 and 12-tile tops
   * - Mutants
     - ``chrt --idle 0 make mutants``
     - When elaboration ends, idle class
     - ``$(nproc)`` runs over the control runs and the rows, and one pool
       of ``$(nproc)`` compile jobs

Every proof has a wall-clock limit of 900 s. The tests and the mutants run
in the idle scheduling class, so they take only the CPU time that the
proofs leave and a proof keeps its core on a 2-core machine. The class is
inherited by every build and simulation, and none of them starts a session
of its own, so the kernel's autogroups cannot give the tests an equal
share. Lint, the elaboration and the Verilator conversions each hold
gigabytes, so lint waits for the proofs and the elaboration for lint. The
mutant stage builds its own schema copy without instrumentation
(``doc/mutants.rst``, section 4) and shares no build with the tests.

Every worker count is taken from the CPUs that the process may use
(``nproc``, or ``os.sched_getaffinity`` in Python), which under ``taskset``
are fewer than the cores of the machine. The compile pool is a GNU make
jobserver (make 4.4 or later), opened by the pytest session or by the mutant
runner and named in ``MAKEFLAGS``. Every Verilator build joins it and also
runs one job of its own, so a build takes the cores that the other builds
and the simulations leave free. ``DACL_BUILD_JOBS`` sets the size of the
pool. The conversions that run at once are limited to one per 3,000 MB of
memory available when the session starts (``DACL_CONVERSIONS``), because
the 12-tile conversion peaks at about 2.5 GB.

The tests of one simulation configuration share one build, made by the
first test that needs it under a lock. The first tests of the largest
builds (12, 3 and 1 tiles, the engine testbench and the resolver) are dealt
one to each worker, so that these builds start together, and the rest follow
longest first (``LONG_FIRST`` in ``dv/conftest.py``). A worker holds only
the next test beyond the one it runs. Each case of the engine testbench runs
in its own simulation, so that the long cases spread over the workers.

The engine testbench build carries the lane twins of the update lane proofs
(``dv/formal/dacl_formal_sva_lane.sv``). The 16 cases of ``LANE_TWIN_CASES``
in ``dv/tests/test_engine.py`` run with the twins checking, and the other
cases pass ``+lane_twins_off``. A twin assertion that fires fails the
engine case.

``make elab`` elaborates the wrapper ``syn/dacl_elab_sizes.sv``, which
instances ``dacl_top`` at 1, 3 and 12 tiles with every port on a port of its
own, in one Yosys run (``syn/elab.tcl``). ``read_slang`` keeps the hierarchy
with instance caching on, so instances of equal parameters share one module
and each distinct module is checked once for latches and by ``check
-assert``. ``make elab-N`` elaborates the top of N tiles alone. ``make lint``
runs Verilator with ``-Wall`` at each size, because only the 12-tile top has
four gangs and ``-Wall`` checks widths per parameter set, and slang once on
the same wrapper. ``make lint-slang-N`` checks the top of N tiles alone.

7.2 Simulation Builds
---------------------

A Verilator build converts the design to C++ on one thread and then
compiles it. Every configuration is built once per session and shared by
the tests that use it. The builds that serve more than one test are given
in the following table with the number of tests of ``make test`` that
each serves. Every other build of ``dv/sim.py`` serves one test.

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - Test files
   * - Top level, 3 tiles, 16 TCAM entries
     - 124
     - ``test_top.py``, ``test_top_errors.py``, ``test_top_update.py``,
       ``test_top_recovery.py``
   * - Top level, 1 tile, 16 TCAM entries
     - 28
     - ``test_top.py``, ``test_top_errors.py`` (``test_top_errors_small``),
       ``test_top_update.py`` (``test_top_update_small``), ``test_scrub.py``
       (``test_scrubber_top``)
   * - Top level, 12 tiles, 64 TCAM entries
     - 2
     - ``test_top.py`` (``FullSizeMergeTest``, ``FullSizeRandomSeedElm``)
   * - Engine testbench, 3 tiles, with the lane twins
     - 62
     - ``test_engine.py`` (``test_engine``, ``test_engine_handover``,
       ``test_engine_interlock``)
   * - Epoch controller
     - 2
     - ``test_common.py``
   * - SECDED harness at the widths 6, 17, 39, 64 and 266
     - 5
     - ``test_common.py`` (``test_secded``)
   * - RAM wrappers without macros (4 shapes)
     - 4
     - ``test_common.py`` (``test_ram``)
   * - RAM wrappers on the ASAP7 macro models (5 shapes)
     - 5
     - ``test_common.py`` (``test_ram``)
   * - Lane metadata, 4 tiles
     - 6
     - ``test_lane_meta.py``

The SECDED harness instances every width in one top
(``dv/common/dacl_secded_widths_tb.sv``), and the RAM wrappers every shape
in another (``dv/common/dacl_ram_shapes_tb.sv``), which is built once
without and once with ``dacl_macro_define.sv``, because the macro mapping
is chosen by a define for the whole build. The twin testbench of
``test_formal_sva.py`` is built by that file with ``verilator --binary``,
and its build without a planted bug serves the three seeds of
``test_twins_hold``.

Simulation builds are compiled through ccache. Sources are given to
Verilator relative to the build folder, so the same build in another
checkout gives the same C++ and reuses its objects. The build settings of
``dv/sim.py`` are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Setting
     - Builds
     - Reason
   * - Per-cycle code at ``-O1`` (``OPT_FAST``) in place of Verilator's
       ``-Os``
     - All but the 12-tile top level
     - An earlier 3-tile top-level build compiled in 593 s of CPU time
       against 1,032 s at ``-Os``, and the model ran as fast.
   * - Per-cycle code at ``-O0`` (``OPT_FAST_BUILDS``)
     - 12-tile top level
     - Its build and its two tests of ``make test`` took 1,607 s of CPU
       time against 2,568 s at ``-O1``. The simulations are three times
       slower, but the compilation saves more. At the 1-tile build the
       simulations would lose about as much as the compilation saves, and
       the other builds were not measured at ``-O0``. These figures and
       those of ``-O1`` were taken with g++.
   * - Runtime at ``-Os`` (``OPT_GLOBAL``)
     - All
     - At ``-O0`` the runtime compiles 9 s faster, but it holds the VPI
       that cocotb calls throughout, and every simulation ran about 30 %
       slower.
   * - clang++ (``DACL_CXX``), or g++ where clang++ is not installed
     - All
     - The instrumented engine testbench build compiled in 619 s of CPU
       time with clang++ 14 and the output groups below, against 1,005 s
       with g++ 12 in Verilator's own layout (``DACL_CPU_RECORD``, two
       compile jobs).
       A 1-tile simulation ran as fast at ``-O1`` and about 15 % slower at
       ``-O0``. The precompiled header of clang++ names the build folder,
       so a copy of a build in another folder misses the compiler cache.
       No CI stage takes model objects from another folder, because the
       coverage builds are instrumented and the mutant copies carry the
       schema.
   * - Eight output groups of the per-cycle code (``DACL_OUTPUT_GROUPS``)
     - All
     - With clang++ the 1-tile top level compiled in 231 s against 269 s
       and 271 s in Verilator's own layout at ``-O1``, and in 135 s
       against 146 s and 158 s at ``-O0`` (the Verilator makefile of the
       build, one job, no compiler cache). With g++ the groups saved under
       4 %.
   * - Coverage instrumentation
     - Every build of ``make coverage``, the 12-tile top level included
     - The 12-tile build is the only one that reaches the ``else`` branch
       at line 431 of ``dacl_update_bound_cmd.sv`` (a boundary adjustment
       moving on to the next gang), taken by ``FullSizeRandomSeedElm``.

7.3 Target and Measured Runs
----------------------------

CI must finish within 120 minutes. Its target is a run of at most
30 minutes on 8 cores and at most 90 minutes confined to two CPUs, both on
an idle machine, which leaves room for a slower host.

The latest measured runs were made on clean clones with ``CI=true`` and an
empty home folder, on an 8-core machine with nothing else running. The run
on all cores (``CI=true bash .ci/run``) was made on commit 9b3bffb, before
clang++, the output groups and the test order of section 7.2, eight 1-tile
top-level tests and three engine cases were added. The run confined to two
CPUs (``CI=true taskset -c 0,1 bash .ci/run``) was made on commit 104a4fc,
whose tests and RTL are those of the release. The CPU time of each stage,
as printed by ``.ci/run``, and the figures of the whole run are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - 8 cores, 9b3bffb
     - 2 CPUs, 104a4fc

   * - ``make formal``
     - 206 s
     - 175 s
   * - ``make coverage``
     - 8,619 s
     - 6,604 s
   * - ``make lint``
     - 289 s
     - 240 s
   * - ``make elab``
     - 40 s
     - 32 s
   * - ``make mutants``
     - 2,702 s
     - 2,026 s
   * - Whole run, CPU time
     - 11,856 s
     - 9,079 s
   * - Whole run, wall time
     - 27.1 min
     - 75.9 min

On 8 cores 302 tests passed, every proof passed, the mutant stage killed 86
rows and counted 3 as skipped with all 51 controls passing, and coverage
reached 97.13 % of lines (1,829 of 1,883) and 95.96 % of branches (1,497
of 1,560) with every reachable bin hit. On two CPUs 323 tests passed, every
proof passed, the mutant stage gave the same counts, and coverage reached
97.15 % of lines (1,841 of 1,895) and 95.99 % of branches (1,507 of 1,570)
with every reachable bin hit. The long path of the two-CPU run is the
coverage stage, whose two slowest tests (``FullSizeMergeTest``, 1,861 s,
and ``collision_landing_committed``, 1,611 s) take most of one worker. The
two-CPU run on 94928fe took 101.3 minutes and 12,115 s of CPU time on an
earlier machine of the same size. This run has ten more tests and took less
CPU time, so most of the difference comes from the machine, and the margin
to the 90-minute target depends on it.

8 Purge, Budget and Counter-Read Tests
======================================

8.1 Partial purge in the models
-------------------------------

Both models (``dv/env/model.py`` and ``dv/engine/engine_model.py``) apply
the vector budget to the active bank and to the shadow bank as it will be
after the command, so a vector that only the shadow bank held and that the
command leaves unreferenced does not count. A purge that does not fit as a
whole cleans the vectors that hold the slot bit one at a time, in ascending
order of the lowest shadow table entry that points at each, and keeps each
cleaning only if the budget still holds after it. The models record, for
each stale slot, the chunk-table entries of every chunk memory that still
hold its bit, and follow those entries through boundary splits and merges.

The order depends on the chunk tables alone, so both models decide it from
the rule list. ``test_models_agree_on_purges`` in ``dv/tests/test_engine.py``
runs both models over 300 random commands in one crowded tile, with port
ranges and boundary changes, and requires equal statuses and chunk vectors
after every command. It also requires a partial purge in which a vector was
skipped and a later one cleaned, so that the order decides the outcome.

8.2 Tests
---------

The top-level tests of the following table are run by
``dv/tests/test_top_update.py`` on their own three-tile build with 16 TCAM
entries.

.. list-table::
   :header-rows: 1

   * - Test
     - Feature
   * - ``TcamDeleteEmptyTest``
     - A delete of TCAM rule ``3072 + TcamEntries - 1``, never inserted, as
       the only command after initialization, returns ``SLOT_EMPTY``. After
       a commit every header takes the default, and the entry then takes a
       rule that hits.
   * - ``TcamDeleteTwiceTest``
     - A committed TCAM entry deleted twice in one batch under traffic:
       ``DONE``, then ``SLOT_EMPTY`` (valid in the active bank only), a
       modify action ``SLOT_EMPTY`` and an insert ``TCAM_ENTRY_BUSY``. After
       the commit the entry misses and its neighbour hits.
   * - ``TcamDeletePoisonedTest``
     - Double-bit flip in the shadow bits written invalid by a delete,
       marked by the sweep. A second delete returns ``DONE``, a third
       ``SLOT_EMPTY``, and the entry takes a rule after the commit.
   * - ``CountSingleRemoveTest``
     - Flip of check bit 2 of the source count written by a resync, with
       the removal of boundary 65535 queued behind the commit. It must
       return ``BOUNDARY_IN_USE``, with no uncorrectable error counted or
       logged and the corrected error logged at the count of the shadow
       bank.
   * - ``CountSingleInsertTest``
     - As above with a tile insert over source ports 1 to 6074, which must
       return ``DONE``. The repair port corrected the count before the
       insert read it in every placement tried, so the test passes without
       the wait of the port range as well.
   * - ``TcamBitsSingleTest``
     - Single-bit flip in the shadow bits of a live entry by a modify action
       queued behind a commit. A modify action returns ``DONE`` and an
       insert ``SLOT_OCCUPIED``, right behind the write and behind a second
       commit, with only corrected errors reported.
   * - ``BoundaryMarkedRefusalTest``
     - Double-bit flip in an added source boundary, marked by the sweep. A
       removal and an insert over the list return ``UNCORRECTABLE``, and
       the error is logged and counted. The restore of the lost value ends
       both.
   * - ``TcamBitsDoubleTest``
     - Double-bit flip in the shadow bits of a live entry. The modify action
       behind it and an insert return ``UNCORRECTABLE``, and after a delete
       and a commit the entry takes a rule.
   * - ``PartialPurgeTest``
     - A wildcard among 39 exact rules on the last source byte is deleted
       under traffic with ``DONE_STALE``, deleted again before the commit
       with no progress, and freed by the delete after the commit. A
       wildcard among 50 exact rules in a second tile takes one delete per
       commit until it is free, four in all.
   * - ``PartialPurgeOrderTest``
     - A wildcard over 40 rules on the first source byte, inserted from
       byte 39 down to byte 0, and one rule over bytes 64 to 127, is
       deleted with ``DONE_STALE``. Taken by the lowest chunk value, the
       purge cleans bytes 0 to 20 and leaves 21 to 39, so an insert on
       byte 5 is ``DONE`` and one on byte 30 ``NO_VECTOR_SPACE``. A purge
       in ascending ID order gives the opposite when the IDs follow the
       insert order.
   * - ``StaleSlotInsertTest``
     - A stale slot whose leftover bits block its purge. An insert with an
       exact source address needs chunk 3 clean and is refused with
       ``NO_VECTOR_SPACE``. An insert with an exact destination and
       protocol fits and is ``DONE``, and it wins the headers it matches
       after the commit.
   * - ``StalledCounterReadTest``
     - Thirteen reads and clears of one rule under traffic that hits it,
       each followed after 0 to 60 cycles by a 400-cycle hold of
       ``m_axis_res_tready``, then ten more, each pushed right behind a
       modify action of the same rule under 90 % output backpressure, and
       twenty more behind a delete in another tile, with the hold starting
       0 to 304 cycles after the pushes, so that an earlier maintenance
       slot is still in the pipeline. The sequence number of each
       completion and the counts of both generations are checked against
       the hits of the headers below it.

The tests of the following table are run by the same file on the one-tile
build with 16 TCAM entries.

.. list-table::
   :header-rows: 1

   * - Test
     - Feature
   * - ``TcamBitsSingleProbeTest``
     - Single-bit flip in the shadow bits of TCAM entry 3075, written by a
       modify action or a delete and committed. The probes are pushed
       behind the commit, so they start as its resync ends, while the
       repair port has not yet run. A read and clear of the live entry
       returns ``DONE`` with both generations 1, a delete returns ``DONE``
       and keeps generation 1, and for bits written invalid a delete
       returns ``SLOT_EMPTY`` and an insert ``DONE``. Only corrected errors
       of the entry are reported.
   * - ``ProfileSingleCommandsTest``
     - Single-bit flip in the shadow profile of tile 0, kept with the
       scrubber off. Three boundary adds, an insert, two removes
       (``BOUNDARY_IN_USE``, then ``DONE``), a delete and a second insert
       complete as with a clean word, with no uncorrectable error before or
       after the commit.
   * - ``TcamDeleteBothBanksTest``
     - Double-bit flip in the shadow bits of a live entry, marked by the
       sweep and committed, so both banks are poisoned. A delete returns
       ``DONE``, a second one ``SLOT_EMPTY`` with the active bank alone
       poisoned, and an insert, a modify action and a read and clear
       ``UNCORRECTABLE``. After the commit a read and clear shows both
       generations 0, and a delete of the entry whose deletion was
       committed returns ``SLOT_EMPTY``.

The engine tests of the following table are run by
``dv/tests/test_engine.py`` on the engine testbench, in which every check
of the tables, counts and vectors comes from the engine model. Its harness
(``dv/engine/engine_harness.sv``) connects the lookup units and the update
engine as ``dacl_top`` does, without the register block and the queues.
The error sources are numbered as in ``dacl_top``
(``ErrSources = NumTiles + 8``, two of them for the resolver, one per error
kind), and the resolver takes the engine's profile-bad flags, so a header
of a bank with a bad profile word gets the error result as at the top
level.

.. list-table::
   :header-rows: 1

   * - Test
     - Feature
   * - ``partial_purge_wildcard_among_39``
     - The first case of ``PartialPurgeTest``, with the tables and lookups
       checked after every command
   * - ``partial_purge_over_commits``
     - A wildcard among 50 exact rules purged over four commits, every
       second delete under full lookup load
   * - ``stale_slot_insert``
     - The cases of ``StaleSlotInsertTest``, with the refused insert
       leaving tables and counts unchanged
   * - ``collision_landing_after_commit``
     - Landing time of a wildcard insert over 30 committed vectors of one
       chunk memory, each of which meets a signature collision
   * - ``collision_landing_full_chunk``
     - The same over 62 vectors that only the shadow bank holds, which the
       budget allows because the superseded vectors are free within the
       command
   * - ``compare_chains_on_purge``
     - Purge candidates whose signatures meet three stored vectors each,
       with the equal vector built before its colliders, after them, or
       ID 0 behind a vector of signature zero, then an insert candidate
       that meets two colliders and no equal vector
   * - ``stale_insert_unchanged_reads``
     - A wildcard left stale by a partial purge over 48 committed vectors
       takes a wildcard again, so its residue entries read back unchanged,
       after two inserts that need the residue cleaned are refused
   * - ``last_free_id_returned``
     - Chunks 2 and 3 committed with one free ID each. Inserts that need
       one new vector in one chunk and two in the other are refused, and an
       insert that needs one in each then lands
   * - ``insert_purge_back_to_back``
     - Insert, delete, insert and delete of one slot queued back to back
       over 63 shadow-only IDs under full lookup load and random output
       stalls, with the tables checked after each completion
   * - ``landing_plan_worst_case``
     - Landing time of a wildcard insert over 63 shadow-only IDs of one
       chunk memory, ID 0 among them, under full lookup load
   * - ``fill_read_upset_keeps_pair``
     - The insert of ``landing_plan_worst_case`` without lookup load, with
       the wildcard below the split rules in priority. Once the fill has
       begun, two data bits of a deferred ID in the middle of the order are
       inverted in the vector memory, so its fill read is answered
       uncorrectable. The insert must return ``DONE``, the ID must keep its
       entries and signature, which give the error result after the commit,
       every other entry, count and sampled lookup must follow the model with
       the new rule, and tile 0 must report the read
   * - ``fill_compare_upset_counts_unequal``
     - The same insert with three split rules in slots whose signature
       constants XOR to zero, so that two deferred IDs share a signature.
       The fill writes the vector of the lower one and then compares the
       other's candidate with it. The written vector is upset in two data
       bits before that compare, which is answered uncorrectable. The insert
       must return ``DONE``, the compared candidate's entries must follow
       the model, the entries of the upset vector must stay on it and give
       the error result after the commit, and tile 0 must report the compare
   * - ``boundary_add_refused_at_edit``
     - Source boundaries 1000, 2000 and 3000, a rule over source ports 2000
       to 2999 and two commits on three tiles, then an add of 5000, which
       writes shadow record 3 and gives the timing of a clean add. An add
       of 500 is pushed so that the sweep reads record 3 about 8 cycles
       before its probe is answered, and two check bits of the record are
       flipped in the cycle after that answer. The flip must fall between
       the probe's answer and the edit request, and the record must be
       marked once while the edit waits. The add must return
       ``UNCORRECTABLE`` with the tables and lane counts of every tile
       unchanged, the restore of 5000 at position 3 must return ``DONE``,
       and after a commit every tile must follow the model and source port
       2000 must hit the rule
   * - ``boundary_add_over_count_upset``
     - Source boundaries 1000, 2000 and 3000 and a rule over source ports
       2000 to 2999 in tile 0, committed twice. A commit whose resync
       writes the source count of the new shadow bank with data bits 1:0
       inverted (0 with the check bits of 3, written flag clear) is
       followed at once by an add of 3500. The count must be seen holding
       the upset, the add must return ``DONE``, every tile and both banks of
       both lists must follow the model with clean check bits, and after
       600 cycles the only report of the port range must be one corrected
       error at the shadow count. After two commits the lists must still
       follow the model, and headers on source ports 0, 999, 1000, 2000,
       2999, 3000, 3499, 3500 and 65535 must classify as the model gives
       without the error flag
   * - ``insert_translation_over_count_upset``
     - As above with an insert into slot 2 of tile 0 of a rule on every
       field with priority 10 and action 0x6000, whose range translation
       meets the count. The insert must return ``DONE``, and after the
       commits the model gives the new rule on every header
   * - ``boundary_edit_moved_list``
     - Source boundaries 1000 and 3000 and a rule over source ports 1000 to
       2999, committed twice, then 2000 added, so that its record is
       written since the resync. The watch of table writes must see the
       chunk-table writes, lane word changes and record changes of that
       add. An add of 2500 probes position 2, and in the cycle after the
       probe's answer record 1 is replaced by a valid record of 2600, which
       moves 2500 to position 1. The add must return ``UNCORRECTABLE``, no
       chunk table, port-chunk lane word or record other than the replaced
       one may be written, the tables and lane counts must stay as they
       were, and the replaced record must be the only change of the lists
   * - ``boundary_remove_moved_list``
     - As above with a removal of 2000, which probes position 1, and record 1
       replaced by a valid record of 1500, which moves 2000 to position 2.
       The removal must return ``UNCORRECTABLE`` with nothing written
   * - ``boundary_add_over_written_upset``
     - Source boundaries 1000, 2000 and 3000 and a rule over source ports
       3000 to 65535, committed twice, then 5000 added at record 3. Two
       check bits of record 3 are flipped 8 cycles after the sweep has read
       it, and an add of 500, which would shift the record, follows. The add
       must return ``UNCORRECTABLE`` with no chunk-table write, lane word
       change or record change, the tables and lane counts unchanged, and
       every list as the model gives it except record 3, which keeps the
       flip. The port range must report record 3 once, as uncorrectable
   * - ``landing_plan_one_e_rebuild``
     - The insert of ``landing_plan_worst_case`` over one E word made
       uncorrectable through the injection of the last rule before it. The
       tile rebuilds the word during the walk, and the insert must walk
       once and then read the kept word again in one round
   * - ``landing_plan_two_e_rebuilds``
     - The same insert over words 1 and 127 of the source-port chunk, made
       bad by the shifts of a boundary removal and a boundary add. One walk,
       then one round that reads word 1 and then word 127
   * - ``landing_plan_first_and_last_e_words``
     - The same insert over words 0 and 127 of the source-port chunk, the
       first and the last word its walk reads there, made bad by an exact
       rule over source-port interval 0 and by a boundary add. One walk,
       then one round that reads word 0 and then word 127
   * - ``landing_plan_e_words_in_two_chunks``
     - The same insert over word 127 of chunks 8 and 9, made bad by a
       boundary add of each field and read in the same cycle of the walk,
       so that two chunks rebuild at once. One walk, then one round that
       reads both words in its first cycle
   * - ``landing_plan_second_round``
     - The same insert over words 1 and 3 of chunk 8, made bad by the
       shifts of two boundary removals. The walk reads word 3 while the
       tile still rebuilds word 1, so the first round starts the rebuild of
       word 3 and a second round reads it again
   * - ``test_reread_checks_find_faults``
     - Pure Python, without a simulation. Made-up traces are fed to the
       re-read checks of the five cases above. The two good traces (one
       round and two rounds) must pass, and each of eight traces with one
       fault must fail: a second walk, kept words read out of order, a
       third round, a cycle without a slot request, a round started while
       ``repair_busy`` is high, a slow rebuild without and with slots
       already requested, and a word still uncorrectable in the last round.
       The good trace of one round must also fail when two rounds are
       expected
   * - ``refusal_by_third_kept_word``
     - An insert under full lookup load over words 1, 3 and 5 of chunk 8,
       made bad in E by three boundary removals. The walk keeps words 1 and
       3 and meets word 5 as a third kept word, so the insert must return
       ``UNCORRECTABLE``, and a delete of its slot then ``SLOT_EMPTY``
   * - ``refusal_after_second_round``
     - The same insert over words 3 and 5 of chunk 8, after word 1 was left
       bad in its active half only by a removal before a commit. The tile
       rebuilds word 1 during the walk, so the lane keeps words 3 and 5
       unrebuilt, the first round starts the rebuild of word 3 only, and
       word 5 is answered uncorrectable with ``repair_busy`` high at its
       second re-read. Two rounds, then ``UNCORRECTABLE``
   * - ``delete_refused_over_kept_words``
     - A delete of a live rule over the words of
       ``refusal_by_third_kept_word``. It must return ``DONE_STALE`` with
       the slot stale, a second delete must continue the purge over the
       word left bad, land with ``DONE`` and leave E clean, and a third
       must return ``SLOT_EMPTY``
   * - ``test_refusal_checks_find_faults``
     - Pure Python, without a simulation. Made-up traces are fed to the
       read checks of the three refusal cases. A trace of two rounds whose
       second kept word is still under rebuild in the second round, and one
       with a third kept word, must pass, and each of nine traces with one
       fault must fail: a third round, a word read again after a clean
       answer, kept words out of order, a kept word left out of a round, the
       third word read again, a second walk, a cycle without a slot request,
       a round started while ``repair_busy`` is high, and other words met
       than those made bad
   * - ``engine_copy_rebuild``
     - A double-bit flip in the E copy of one word only, which the next
       insert meets in its walk and completes after the tile rebuilds the
       word from L
   * - ``resync_holds_for_rebuild``
     - A half bad in the E copy only, left by an injection into an insert
       and read first by the resync of the next commit, once without
       lookups and once under full lookup load. The sequencer must issue no
       read and request a maintenance slot in every cycle from two cycles
       after the uncorrectable answer until ``repair_busy`` falls, write
       nothing poisoned, and read the word again with a clean answer. E
       keeps the bad half through the resync, and the next insert must
       rebuild it
   * - ``single_tile_profiles``
     - Profile commands on tile 0 and then tile 1 alone, not a whole gang.
       After each, the profile of every tile in both banks must match the
       model, so a command must change only the tile it names
   * - ``idle_engine_requests_no_slot``
     - A header offered every cycle while the engine is idle after reset
       and after each of six command kinds. The engine must request no
       maintenance slot and be granted none in the 100 idle cycles that
       follow
   * - ``insert_completes_after_counter_write``
     - The result output ready one cycle in four and held low for 300
       cycles after each action take of an insert, so that its counter take
       comes at least 200 cycles later. No insert may complete before both
       takes
   * - ``tcam_entry_reuse``
     - A TCAM entry modified and deleted, an insert into it refused with
       ``TCAM_ENTRY_BUSY`` before the commit and taken after the resync,
       then replaced through a free entry with a modify action of the new
       rule in the same batch, and finally deleted and inserted again after
       its bank bits were made uncorrectable in the active bank. Lookups on
       both sides of every commit and the counters of each rule must be
       the model's
   * - ``lane_metadata_rebuild``
     - A double-bit flip in the lane metadata word of IDs 0 and 1 of tile 0
       in every lane. The delete that meets it leaves its slot stale and the
       tables unchanged, inserts are refused until the word is rebuilt
       (within 5,000 cycles of the first refusal, without the scrubber), and
       then the tile takes commands with counts and signatures as the model
       gives them
   * - ``lane_metadata_rebuild_retry_20``, ``lane_metadata_rebuild_retry_100``
     - The same flip, with the refused insert retried every 20 or 100
       cycles. Every refusal changes nothing, and the rebuild must end
       within the bound of the interface specification (section 6.4)
   * - ``lane_metadata_rebuild_other_tiles``
     - The same flip, then inserts and deletes on tiles 1 and 2 with a
       command always waiting. The queue must be held after 1,024 cycles,
       no command may be taken between the hold and the end of the rebuild,
       and every completion follows the model in order
   * - ``lane_metadata_rebuild_restarted``
     - A commit while a rebuild is paused logs the word again, and the
       rebuild then ends within 800 idle cycles
   * - ``walk_single_bit_lane_metadata``, ``walk_double_bit_lane_metadata``,
       ``walk_profile_steps``
     - Engine walk steps through the scrub port over single-bit and
       uncorrectable lane metadata and profile words: what is corrected,
       logged and counted
   * - ``walk_step_times``
     - Time of each walk step against the pass length of the design
       specification
   * - ``walk_step_waits_for_commands``, ``walk_step_meets_command``,
       ``walk_step_meets_commit``
     - A step waits while a command runs or waits, and a command or commit
       that meets a step is not delayed
   * - ``command_waits_for_resync`` (``interlock_tests.py``)
     - A command queued behind a commit is taken in the cycle after the
       engine's resync ends and is decoded with the epoch resync already
       over. With the engine's view of the epoch resync held high past the
       pop, the commit and the resync keep their cycles and the command
       completes exactly as many cycles later as the hold lasted after its
       pop
   * - ``lane_injection_without_tile`` (``interlock_tests.py``)
     - Lane metadata injections naming tile 12 and tile 5 of the 3-tile
       build are not taken by inserts on tiles 0 and 2 nor by the resync of
       a commit, which writes every metadata word of every lane, and steps
       over IDs 0 and 1 of all 39 lanes then find nothing. An injection
       naming tile 0 is taken by the next tile 0 insert in all 13 lanes

A command queued behind a commit was taken 145 cycles after the commit was
raised, one cycle after the engine's resync ended at 144, and completed at
151. With the hold it completed at 192, after 41 held cycles, and the commit
and resync figures were unchanged (``command_waits_for_resync``,
``make test``).

The rebuild under retries ended 1,342 cycles (every 20 cycles) and 1,055
cycles (every 100 cycles) after the first refusal, and under a stream of
commands on other tiles 1,452 cycles after it, 404 of them after the hold,
against the bound of 1,824 cycles plus the rest of the running command
(``make test``, ``dv/tests/test_engine.py``).

The wildcard insert over 30 colliding committed vectors landed in 641
cycles under full lookup load, against the limit of 1,200 (``make test``,
``collision_landing_after_commit`` in ``dv/tests/test_engine.py``). The
insert over 62 colliding vectors that only the shadow bank holds landed in
1,087 cycles (``collision_landing_full_chunk``). The wildcard insert over 63
shadow-only IDs without forced collisions, which is the planned worst case
of three slots per touched ID, landed in 1,095 cycles
(``landing_plan_worst_case``). The three figures
come from ``dv/tests/test_engine.py`` at 3 tiles, run by ``make test``.

Every case of the same insert over E words under rebuild checks one walk
of every chunk, the kept words against the bad ones, the number of rounds,
that each round starts after the walk with ``repair_busy`` low on every
chunk and reads only kept words in the order they were kept, a slot
request in every cycle from the second cycle after the first kept answer
to the last re-read, a correctable answer to every read of the last round,
the report of every uncorrectable answer and the tables against the model.
A rebuild may take at most 16 cycles from its answer, or 10 when slots were
already requested, and the re-reads must end within 50 cycles of the last
walk read (section 6.4 of the specification). The landing times against
the limit of 1,200 cycles are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 46 34 20

   * - Case
     - Bad E words
     - Landing (cycles)
   * - ``landing_plan_one_e_rebuild``
     - One word, one round
     - 1,100
   * - ``landing_plan_two_e_rebuilds``
     - Words 1 and 127 of chunk 8
     - 1,101
   * - ``landing_plan_first_and_last_e_words``
     - Words 0 and 127 of chunk 8
     - 1,100
   * - ``landing_plan_e_words_in_two_chunks``
     - Word 127 of chunks 8 and 9
     - 1,107
   * - ``landing_plan_second_round``
     - Words 1 and 3 of chunk 8, two rounds
     - 1,109

A rebuild took 13 cycles when no slot had been requested before its answer
and 6 to 7 cycles when slots were already requested, against the planned 16
and 10. The last re-read came 8 to 19 cycles after the last walk read,
against the planned 50. These figures come from ``dv/tests/test_engine.py``
at 3 tiles, run by ``make test``, as does the 1,095 cycles of
``landing_plan_worst_case``, which is unchanged.

Each refusal case checks the status, a completion within 1,200 cycles,
tables and counts unchanged and as the model gives them, the report of
every uncorrectable answer, one walk of every chunk, the words met under
rebuild against the bad ones, at most two rounds that each start after the
walk with ``repair_busy`` low on every chunk and read the words still kept
in the order they were kept, and a slot request in every cycle from the
second cycle after the first kept answer to the last re-read. It checks
last that the command sends no vector port request (section 6.4 of the
specification). The commands ended as given in the following table, each
case on one bench of one rule and seven source-port boundaries, in about
5,000 simulated cycles and 10 s of wall time (``DACL_BUILD_JOBS=2``, two
workers). All three pass, with no vector port request after the start.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Rounds
     - Completion (cycles)
   * - ``refusal_by_third_kept_word``
     - Two, words 1 and 3, then 3
     - 165, ``UNCORRECTABLE``
   * - ``refusal_after_second_round``
     - Two, words 3 and 5 in both
     - 167, ``UNCORRECTABLE``
   * - ``delete_refused_over_kept_words``
     - Two, words 1 and 3, then 3
     - 160, ``DONE_STALE``, then 346 for the second delete

The collisions are built from the linearity of the signatures. The
constant of each slot is read as the signature of a one-slot vector left by
an exact rule, and a set ``T`` of slots whose constants XOR to the constant
of slot ``w`` is found by elimination over GF(2). Chunk 3 then holds the
pairs ``B_i | T1`` and ``B_i | T2`` for a split of ``T`` into ``T1`` and
``T2``, so the candidate of each vector with bit ``w`` set has the
signature of its partner, and the confirming compare fails.

9 Error Tests
=============

9.1 Method
----------

The error tests (``dv/top/error_tests.py``, run by
``dv/tests/test_top_errors.py``) arm one injection through ``ERR_INJECT``,
make the block write the word that takes the flip, and check results,
statuses, the interrupt, the error logs and ``ERR_COUNTS`` through the ports
only. An injection is armed only when ``STATUS`` shows neither a command nor
a commit's drain and resync running, so that a resync cannot take a flip
meant for the next command. Every test runs traffic while the word is bad
and after it is repaired, on the same build as ``test_top.py`` at 3 tiles
and 16 TCAM entries.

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
* a profile word written with an uncorrectable flip makes every command
  that needs that shadow profile return ``UNCORRECTABLE`` until a profile
  command writes it again, and once committed it gives every header of its
  bank the error result,
* lane metadata written with an uncorrectable flip refuses every insert
  into the tile with ``UNCORRECTABLE`` and leaves the slot of every delete
  stale with ``DONE_STALE``, changing nothing else, until the test notes
  that the word has been rebuilt,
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

9.2 Tests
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
   * - ``ActionWordErrorCountTest``, ``TcamActionWordErrorCountTest``
     - Action RAM
     - Check-bit flip (mask 0x03) in the action word of a catch-all rule in
       slot 6 or in TCAM entry 3073. Ten headers must get the error result,
       and a read and clear must return them on rule 4095 in generation 0
       and nothing on the rule. One tile, no background traffic.
   * - ``ActionWordMixedCountTest``, ``ActionWordMixedStallCountTest``
     - Action RAM
     - Back-to-back runs of hits on a clean rule in slot 5 and error results
       from slot 6, the second test under 30 % output backpressure. Hits
       must count on slot 5 and errors on rule 4095 in generation 0. One
       tile.
   * - ``ActionWordMissCountTest``, ``ActionWordMissStallCountTest``
     - Action RAM
     - As the mixed tests, with IPv6 and ARP misses as a third kind and
       every change of kind in the stream. Misses and errors must both
       count on rule 4095 in generation 0. One tile.
   * - ``ChunkLookupErrorCountTest``, ``VectorErrorCountTest``,
       ``TcamContentErrorCountTest``, ``TcamBitsErrorCountTest``,
       ``BoundaryErrorCountTest``, ``ProfileErrorCountTest``,
       ``DefaultActionErrorCountTest``
     - Chunk table L, vector memory, TCAM entries, port boundaries, tile
       profiles, default action
     - As ``ActionWordErrorCountTest``, with the error in a chunk word or
       vector of the insert, poisoned TCAM content, poisoned TCAM bank bits
       made active by a commit, a poisoned committed boundary, a committed
       profile or a committed default action. One tile.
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
   * - ``ChunkEngineRereadTest``
     - Chunk table E
     - Flip of two check bits in a word of the insert, then a second insert
       over the same words in the same batch. Its walk meets the bad word,
       which the tile rebuilds from L, and the insert must complete
       ``DONE`` with the error logged. A later insert over the words must
       report nothing.
   * - ``VectorMidUpdateTest``
     - Vector memory
     - Uncorrectable vector read in the middle of an update under traffic.
       The insert over the bad vector is refused, the delete's purge leaves
       the slot stale, and a profile command clears the tile.
   * - ``LaneMetadataSingleTest``, ``LaneMetadataDoubleTest``
     - Lane metadata
     - Flip in a metadata word of the insert. Double: the next commands on
       the tile may be refused, and 2,048 cycles later they must succeed.
       This is a wait and not the rebuild bound, which
       ``LaneMetadataRebuildTest`` and the tests of section 9.5 check.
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
       result until the sweep rewrites the record, and the last wrong result
       must come within 1,354 cycles of the commit completion, 330 for the
       resync and 1,024 for the sweep. The specification gives a sweep pass
       of 512 cycles, so the test does not hold the design to it (section
       9.4).
   * - ``SlotMasterSingleTest``, ``SlotMasterDoubleTest``
     - Slot records, master copy
     - Flip in the master word of an insert, then a modify action, a
       delete and commits on that slot, all ``DONE``, and a corrected error
       of table 4. Double: the modify follows at least 1,024 cycles after
       the insert, so that the sweep has rebuilt the word from the lookup
       copy.
   * - ``SlotSweepPairTest``
     - Slot records, master copy
     - Single-bit flips in the master records of slot 5 of tiles 0 and 1,
       written between two visits of the sweep, which finds both in one
       cycle. ``ERR_COUNTS`` read back to back must go from 0 to 2
       corrected errors between two reads (four cycles apart in the run),
       and ``ERR_CORR_LOG`` must name tile 0, the first in log order.
   * - ``SlotRebuildPairTest``
     - Slot records, master copy
     - Double-bit flips in the master records of two slots of tile 0, the
       second 1 to 10 slots after the first, written in one sweep pass.
       While the sweep meets the second record during the rebuild of the
       first, ``ERR_COUNTS`` must read 0x00010001, with ``ERR_CORR_LOG``
       naming the first record and ``ERR_UNCORR_LOG`` the second, and
       0x00010002 a pass later, when the second is rebuilt. Otherwise it
       must read 0x00000002. In the run offsets 1 to 7 gave the first
       outcome and 8 to 10 the second, and at offset 7 both reports fell in
       one cycle.
   * - ``TcamSingleTest``
     - TCAM entries
     - Flip in an inserted entry under saturated input with no update.
       Error results may appear, over at most the repair window.
   * - ``TcamDoubleTest``
     - TCAM entries
     - A two-bit flip in the content of an entry inserted into the shadow
       bank is logged as uncorrectable by the sweep. The entry is deleted,
       committed and inserted again without ever being valid in the active
       bank, so no header may get the error result.
   * - ``TcamValidBitTest``
     - TCAM entries
     - Data flip of the shadow valid bit of a deny entry, written by a
       modify action under saturated input. Headers depend on their own
       bank's bits only, so no result may change before the commit, and the
       new action follows it.
   * - ``BoundarySingleTest``
     - Port boundaries
     - Flip in an added boundary under saturated input. The shadow record
       is repaired before the commit, so every result is exact.
   * - ``BoundaryDoubleTest``
     - Port boundaries
     - The commit follows at least 1,224 cycles after the add, when the
       sweep has marked the record. The resync copies the record and its
       mark into the other bank, so every header from the commit on must get
       the error result and a removal of the boundary returns
       ``UNCORRECTABLE``. A restore of the lost value and a commit must end
       the error results, and the removal then succeeds.
   * - ``BoundaryAddMarkedTest``
     - Port boundaries
     - Check-bit flip (mask 0x03) in source boundary 5000, added behind
       1000, 2000 and 3000 with a rule in slot 1 on ports 2000 to 2999. An
       add of boundary 500 follows the completion of that add after 0 to
       520 cycles in steps of 40. Each round starts from a mark seen within
       one register poll, and an idle gap chosen once puts the sweep's mark
       at least 160 cycles after the add, so the rounds place it before and
       after the probe. Every round must be refused ``UNCORRECTABLE`` with
       the record logged at position 3, less than 16 cycles later than the
       same add refused over the marked record at the start of the round,
       because the probe hands the unmarked record to the repair port. After
       a restore of the logged record, a removal of 500 if it was added and
       two commits, headers at both ends of every interval must hit slot 1
       exactly on ports 2000 to 2999, with no error result. One tile.
   * - ``BoundaryRemoveMarkedTest``
     - Port boundaries
     - As ``BoundaryAddMarkedTest``, with a removal of boundary 1000, whose
       two intervals the rule treats alike, and 1000 added back if it was
       removed. One tile.
   * - ``BoundaryAddCountUpsetTest``
     - Port boundaries
     - Source boundaries 1000, 2000 and 3000 and a rule in slot 1 on ports
       2000 to 2999 with priority 20, committed twice. A data flip (mask
       0x03, ``DATA``) is taken by the resync of a further commit, which
       writes the source count of the shadow bank as 0 with the check bits
       of 3 and its written flag clear. An add of boundary 3500 is pushed as
       soon as the commit completes. The commit and the add must complete
       ``DONE``, with one corrected and no uncorrectable error counted by
       then. After 600 cycles adds of 1000, 2000, 3000 and 3500 must return
       ``BOUNDARY_PRESENT``. After two commits, headers on source ports 0,
       999, 1000, 1999, 2000, 2999, 3000, 3499, 3500 and 65535 must hit
       slot 1 (action 0x5151) exactly on 2000 to 2999 and miss elsewhere,
       with no error result. ``ERR_CORR_LOG`` must name table 6 at the count
       of the shadow bank, ``ERR_COUNTS`` must hold exactly one corrected
       error, and the register checks of a single-bit error must hold. The
       test prints the cycles from the completion of the commit to the push
       and from the push to the pop. One tile.
   * - ``InsertCountUpsetTest``
     - Port boundaries
     - As ``BoundaryAddCountUpsetTest``, with an insert into slot 2 of a rule
       that matches every IPv4 header (priority 10, action 0x6000) in place
       of the add. Adds of 1000, 2000 and 3000 must return
       ``BOUNDARY_PRESENT``. The insert's range must be translated into
       every interval of the list, so every header must hit slot 2. One
       tile.
   * - ``BoundaryRemoveCountUpsetTest``
     - Port boundaries
     - As ``BoundaryAddCountUpsetTest``, with a removal of boundary 1000,
       whose two intervals rule 1 treats alike, in place of the add. Adds of
       2000 and 3000 must return ``BOUNDARY_PRESENT`` and a removal of 1000
       ``BOUNDARY_ABSENT``, and the headers must hit slot 1 exactly on ports
       2000 to 2999. One tile.
   * - ``BoundaryWrittenUpsetTest``
     - Port boundaries
     - The list and rule of ``BoundaryAddCountUpsetTest``, then a data flip
       (mask 0x03, ``DATA``) taken by an add of boundary 3500, whose record
       at position 3 then holds 3503 with the check bits of 3500 and its
       written flag set. An add of boundary 500 follows the completion of
       that add after 0 to 520 cycles in steps of 40, each round from a
       reset. An idle gap before the add, chosen once from 0 to 520 cycles
       in steps of 40, puts the sweep's mark 160 to 400 cycles after the
       add completes, and the rounds must include pushes both before and
       after the mark shows in ``IRQ_STATUS``. Every round must return
       ``UNCORRECTABLE``, with ``ERR_UNCORR_LOG`` naming table 6 at position
       3 of the shadow source list and ``ERR_COUNTS`` holding exactly one
       uncorrectable and no corrected error. After a restore of 3500 at
       position 3 (``DONE``), adds of 1000, 2000, 3000 and 3500 must return
       ``BOUNDARY_PRESENT`` and a removal of 500 ``BOUNDARY_ABSENT``. After
       two commits and 600 cycles the headers of
       ``BoundaryAddCountUpsetTest`` must hit slot 1 exactly on ports 2000
       to 2999 with no error result, and no error may be counted or
       flagged. One tile.
   * - ``InsertWrittenUpsetTest``
     - Port boundaries
     - As ``BoundaryWrittenUpsetTest``, with an insert into slot 2 of a rule
       on source ports 3000 to 3499 (priority 10, action 0x6000), whose
       upper end needs the bad record, in place of the add of 500. After
       the restore a delete of slot 2 must return ``SLOT_EMPTY``. One tile.
   * - ``ProfileSingleTest``, ``ProfileDoubleTest``
     - Tile profiles
     - Flip in a profile command. Double: every header must get the error
       result after the commit, until the gang's profiles are written again
       by a whole-gang command and committed.
   * - ``DefaultActionSingleTest``, ``DefaultActionDoubleTest``
     - Default action
     - As for profiles, with a modify action of rule 4095. Only headers
       that miss use the default action and get the error result. Its action
       word is not checked while the default action is bad.
   * - ``ResyncInjectionTest``
     - Slot records, chunk tables
     - Single-bit injections armed right after each of four commits. A
       chunk-table flip lands in the resync's copy. A slot-record flip must
       still be armed when the resync ends and lands in the next insert or
       modify of the tile. Rules of each batch must still hit after the next
       commits, and no uncorrectable error may be reported.
   * - ``ActionWordScrubTest``, ``ChunkLookupScrubTest``,
       ``VectorScrubTest``
     - Action RAM, chunk table L, vector memory
     - A single-bit error left in the word is found by two scrub passes at
       the fastest interval and corrected in place, so later lookups report
       no error.
   * - ``LaneMetadataScrubTest``
     - Lane metadata
     - Single-bit flip in the metadata of an insert, left until the
       engine walk finds it. The next command on the tile must report
       nothing, so the word was corrected in place.
   * - ``LaneMetadataRebuildTest``
     - Lane metadata
     - Flip of two check bits in the metadata an insert writes back in all
       13 lanes of tile 0. The next insert is refused, and after a second
       injection the next delete leaves its slot stale. Each time the
       engine must rebuild the words once idle, logged as 13 corrected
       errors within 2,400 cycles of reading the completion of the command
       that met the word (2,300 cycles for a rebuild under saturated input
       and 100 cycles of polling), and the command after it must complete
       as the model says.
   * - ``ProfileScrubSingleTest``, ``ProfileScrubDoubleTest``
     - Tile profiles
     - Flip in the shadow profile of tile 2, found by the engine walk
       before any use. Single: the commit and the next insert report
       nothing. Double: an insert into the tile, a boundary command and a
       single-tile profile command return ``UNCORRECTABLE`` until a
       whole-gang command writes the profiles again.
   * - ``LaneMetadataRetryTest``
     - Lane metadata
     - Flip of two check bits in the metadata an insert writes back in tile
       0, then the insert retried every 100 cycles under traffic. The
       rebuild must be logged and the insert taken within the bound of the
       interface specification (section 6.4) counted from the first push,
       with one landing time allowed for the command running when the
       queue is held.
   * - ``PurgeVectorDoubleTest``
     - Vector memory
     - A vector written with two flipped bits is read by the purge of a
       delete. The delete completes ``DONE_STALE``, the record is cleared,
       and every later delete in that tile is stale until a profile command
       clears the tile, as the model gives it.
   * - ``TcamValidBitCommitTest``
     - TCAM
     - Flip of the valid bit of a shadow TCAM entry, then a commit at once.
       The results follow the model around the repair.
   * - ``ChunkEngineScrubTest``
     - Chunk table E
     - Single-bit flip in the engine copy, found and corrected by the tile
       walk, after which the next commands report nothing.
   * - ``DefaultActionScrubTest``
     - Default action
     - Check-bit flip of the default action written by a modify of rule
       4095, committed, then found by the action walk, counted in
       ``SCRUB_ERRORS`` and corrected, after which nothing more is
       reported.
   * - ``ScrubPassTest``
     - All walked tables
     - ``SCRUB_CONTROL`` reads 0 after reset, and three passes at the
       fastest interval without traffic take the pass length of the design
       specification, at most 16 cycles less each. The test also runs on
       the 12-tile build in ``make test-full``.

``SlotSweepPairTest`` and ``SlotRebuildPairTest`` find the phase of the
sweep from a single-bit upset in tile 2 and place their records by the
sweep timing measured at run time (one slot per cycle in order, the tiles
in step), which the specification does not give. If that timing changes,
they fail with a message that says so. Both ran in ``make test`` and
passed.

9.3 Scrubber Targets
--------------------

The scrubber runs at its fastest interval (``SCRUB_CONTROL`` = 1) in the
tests of the following table. The figures are printed with the prefix
``MEASURED``. Those measured so far by ``make test`` at 3 tiles and 16 TCAM
entries are a pass of 9,991 cycles without traffic (``ScrubPassTest``),
1.000 header per cycle with no update (``ScrubThroughputIdleTest``), 0.977
header per cycle with updates back to back (``ScrubThroughputUpdatesTest``),
a worst landing time of 360 cycles (``ScrubLandingTimeTest``) and a guard
cost of 0.0458 of the headers at 16 cycles and 0.0884 at 4 cycles under
saturated input (``ScrubGuardSixteenTest``, ``ScrubGuardFourTest``).
``SweepPeriodTest`` measured wrong results of the upset record over 503
cycles, the last 428 after the commit completion. ``make test-full`` runs
``ScrubPassTest`` on the 12-tile build with 64 TCAM entries, where the action
RAM walk is the longest, and measured 25,095 cycles per pass against 25,099.
Its simulation took 1,130 s of CPU time on a made build.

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
     - ``max(2432, 4 (2 (256 NumTiles + TcamEntries) + 2), 1664 NumTiles +
       4996) + 3`` cycles per pass without traffic (9,991 at 3 tiles and
       25,099 at 12 tiles with 64 TCAM entries)

9.4 Readings
------------

The specification gives the repair window and the sweep of each flop table
(section 2.3 for the port boundaries, 4 for the slot records and 6.6 for
the TCAM), and section 6.4 of the interface specification gives the bounds
of a lane metadata rebuild. The unit cases of section 3.5 check the repair
windows, the boundary and TCAM sweeps and the master rebuild against these
figures. The rebuild bounds are checked by ``LaneMetadataRebuildTest``,
``LaneMetadataRetryTest`` and the tests of section 9.5. The limits of the
following table are looser than the figures they stand for, so the tests
named there would pass a design that misses a figure by less than the
difference.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Limit
     - Specification
     - Tests
   * - Repair of a single-bit upset in a flop record
     - By the start of cycle ``t + 4`` for the port boundaries, 5 cycles for
       the lookup copy of the slot records and ``t + 8`` for the TCAM
     - The top-level tests allow 16 cycles (``REPAIR_WINDOW`` in
       ``dv/top/error_tests.py``):
       ``SlotLookupCommitTest``, ``TcamSingleTest``,
       ``TcamValidBitCommitTest``, ``BoundarySingleTest``,
       ``ResyncInjectionTest``, ``BoundaryActiveRestoreTest`` and
       ``BoundaryMarkedRepairTest``
   * - Sweep of the lookup copy of the slot records
     - One pass in 512 cycles with no update active
     - ``SweepPeriodTest`` allows 330 + 1,024 cycles after the commit
       completion (``SWEEP_PERIOD`` in ``dv/top/error_tests.py``), and the
       resolver case ``sweep_period`` allows ``4 x SliceSlots`` cycles
       (1,024 at 256 slots)

The interface specification also gives the data bits that the flip
mask reaches in the flop records (section 6.1), and the tests follow it,
for example with mask 0x04 and ``DATA`` for the valid bit of the TCAM bank
bits. A hit whose counter word is uncorrectable gets its normal result,
because the counter does not feed the result (interface specification,
section 4.1).

The documents leave open the points of the following table, and the tests
take the readings given there.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading of the tests
   * - Address field of the error logs of the action RAM, the counters,
       the queues and the tile profiles (tables 7 to 11)
     - Not checked
   * - Corrected errors counted for a word that several reads find before
       its repair
     - At least one
   * - Vector word that takes the flip when one insert writes all 13
       chunks of a tile
     - Any vector the insert writes
   * - Completion of a command whose queued image is uncorrectable
     - ``UNCORRECTABLE`` with the pushed opcode and rule ID
   * - Completion record read while uncorrectable
     - Not compared

The address field, where the interface specification gives it, is checked
for tables 0 to 2 against the chunk and value of the exact rule, for the
lane metadata (table 3) as a lane of tile 0 (``LaneMetadataScrubTest``,
``LaneMetadataRebuildTest``), for the master slot records (table 4) as the
tile and slot (``SlotSweepPairTest``, ``SlotRebuildPairTest``), and for the
port boundaries (table 6) as the field and position of the bad record
(``BoundaryDoubleTest``, the marked, count upset and written upset tests of
section 9.2 and the boundary tests of section 9.5). It is not checked for
the TCAM (table 5), the lookup copy of the slot records (table 12) or the
default action (table 13).

9.5 Recovery and Rebuild Tests
------------------------------

The tests of ``dv/top/recovery_tests.py``, run by
``dv/tests/test_top_recovery.py`` on the build of section 9.1, check that
every poisoned flop record ends without a reset, the lane metadata rebuild
bounds, and the refusal of a bad or malformed command of every opcode. The
model keeps the boundary records that a test marks as lost, refuses a
boundary command or a range translation on their field with
``UNCORRECTABLE`` and answers the restore boundary command. It restores
only the value that was lost, and any other restored value stops the
replay. The tests are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``ChunkBothCopiesTest``
     - Double-bit flip with ``ERR_INJECT.BOTH_COPIES`` in the chunk words
       of the exact rule's insert. Headers of the rule must get the error
       result after the commit, an insert over the words returns
       ``UNCORRECTABLE``, and a profile command on the tile and a commit
       end both.
   * - ``TcamContentRecoveryTest``
     - Double-bit flip in the content of an inserted and committed entry
       under saturated input. Every header must get the error result until
       a delete and a commit, none after that commit, and the entry takes
       the rule again after the resync.
   * - ``TcamBankBitsRecoveryTest``
     - Double-bit flip in the shadow bank bits written by a modify action of
       a live entry. A modify and an insert on the entry return
       ``UNCORRECTABLE``, the delete returns ``DONE``, and the entry takes
       the rule again after the commit. No result may change.
   * - ``MasterRebuildMatchingTest``
     - Double-bit flip in the master slot record of an insert, under
       saturated input in which a catch-all rule makes every header match in
       tile 0. The rebuild must be logged as a corrected error within one
       sweep pass (512 cycles) and the rebuild bound (32 cycles) of the
       insert's completion, plus 16 cycles of polling, and a modify action
       on the slot then returns ``DONE``.
   * - ``ProfileRestoreTest``
     - Double-bit flip in the profile of tile 0 that a resync writes into
       the shadow bank, logged as uncorrectable. One scrub pass at the
       fastest interval must restore it, so the next commit, an insert
       into the tile and the traffic report nothing.
   * - ``BoundaryShadowRestoreTest``
     - Double-bit flip in the source count that a resync writes into the
       shadow bank. The record must be restored with no command, the next
       commit must give no error result, and an added boundary returns
       ``DONE``.
   * - ``BoundaryActiveRestoreTest``
     - As above with a second commit right behind the first, so the record
       may become active before the repair. Error results may last at most
       the repair window.
   * - ``BoundaryMarkedRepairTest``
     - A marked boundary committed into both banks, then a single-bit flip
       in the source count by the next resync, which must be corrected
       within the resync bound plus the repair window of the commit's
       completion. A restore below its lower neighbour returns
       ``OUT_OF_ORDER``, one at an unmarked position ``BOUNDARY_PRESENT``,
       and the restore of the lost value and a commit end the error
       results.
   * - ``MetadataSaturatedBoundTest``
     - Held lane metadata word under saturated input and a queue kept four
       modify actions deep on tile 1. The rebuild must be logged within
       3,324 cycles of the push of the refused insert, plus the longest
       command of the stream.
   * - ``MetadataRestartCommitTest``, ``MetadataRestartAddBoundaryTest``,
       ``MetadataRestartRemoveBoundaryTest``, ``MetadataRestartOtherTileTest``
     - Without traffic, one rebuild runs undisturbed and gives its length.
       A second is interrupted three quarters of the way by a commit, an
       added boundary, the removal of an unused boundary or an insert into
       tile 1. After a restarting command at least half a rebuild must
       remain, and after the insert into tile 1 less than half.
   * - ``BadImageEveryOpcodeTest``, ``BadCommitImageTest``
     - Double-bit flip in the queued image of one command of each of the
       eight opcodes other than the commit, and of a commit. Each returns
       ``UNCORRECTABLE``, changes nothing and leaves ``STATUS`` idle.
   * - ``MalformedEveryOpcodeTest``
     - A malformed command of every opcode that can return ``MALFORMED``,
       and opcodes 0 and 10.
   * - ``CommandStatusesTest``
     - One command refused with each of ``SLOT_OCCUPIED``,
       ``RANGE_NOT_ON_BOUNDARIES``, ``TCAM_ENTRY_BUSY``, ``SLOT_EMPTY`` (delete
       and modify), ``BOUNDARY_PRESENT``, ``BOUNDARY_ABSENT``,
       ``BOUNDARY_IN_USE`` and ``GANG_NOT_ALIGNED``, and a read and clear
       that completes ``DONE``. ``BOUNDARY_LIST_FULL`` is left to
       ``BoundaryListFullTest``, because filling a list takes 125 commands.
   * - ``HeaderKindsTest``
     - Plain, fragment and truncated IPv4 and IPv6 headers and a non-IP
       header against a tile rule, a TCAM rule and a miss, first in IPv4
       tiles with one tile disabled and then in an IPv6 gang, with a commit
       under traffic and profile commands of every profile with and without
       the whole-gang bit.

The tests of ``dv/top/poison_tests.py``, run by ``test_top_poison`` of
``dv/tests/test_top_recovery.py`` on the same build, check that a
chunk-table half bad in both copies is never copied as clean data by the
resync, that a boundary command whose shift would copy it is refused, and
that a half bad in one copy is taken from the other. The flips of the first
three tests are armed with ``ERR_INJECT.BOTH_COPIES`` and ``DATA``, so a
copy that re-encodes the half points the entry at another vector. The port
rule of the shift tests is exact in every chunk, and its source-port
interval has the lowest word index of all its chunk values, so the first
word the insert writes, which takes the flip, is in the source-port chunk
alone. Before the profile command that ends each case a further commit makes
the half copied by the last resync live. The tests are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``PortShiftAddTest``
     - The insert of the port rule makes source-port entry 1 (port 1000) of
       tile 0 bad in both copies. In the same batch boundary 500, whose shift
       would move the entry, returns ``UNCORRECTABLE`` and changes nothing,
       and boundary 2000 in the interval above returns ``DONE``. After the
       commit every IPv4 header of port 1000 must get the error result, the
       lookups must log the entry, and an insert over the interval returns
       ``UNCORRECTABLE``, until a profile command and a commit rewrite the
       tile.
   * - ``PortShiftRemoveTest``
     - As above with entry 2. The removals of boundary 500, whose two sides
       hold the same vectors in every tile, and of boundary 1001 just above
       the entry return ``UNCORRECTABLE``. Boundary 3000 is then inserted and
       removed, both ``DONE``.
   * - ``ShadowDeleteTest``
     - The exact rule's insert makes some of its chunk words bad in both
       copies, and the rule is deleted in the same batch. The delete returns
       ``DONE_STALE`` and changes no table. After the commit the headers of
       the rule must get the error result, an insert into the tile returns
       ``UNCORRECTABLE`` and a second delete ``DONE_STALE``, until a profile
       command and a commit rewrite the tile.
   * - ``OneCopyResyncTest``
     - The exact rule's chunk words bad in the lookup copy only, committed.
       Headers of the rule must get the error result until the next commit,
       which makes the half copied by the resync live, and none after it.
       Inserts and a delete over the words then complete with nothing
       reported.
   * - ``OneCopyScrubTest``
     - The same flip left in the shadow bank, where two scrub passes must
       take it from the engine copy. Two commits then make the repaired half
       and its resync copy live, and every result stays exact.
   * - ``OneCopyShiftEngineTest``, ``OneCopyShiftLookupTest``
     - The port rule's source-port entry bad in the engine copy or the lookup
       copy only, renumbered by the insert of boundary 500 in the same batch.
       The add returns ``DONE``, with the engine copy's error logged by a
       read of the boundary command, and every result after the commit stays
       exact.

The tests of ``dv/top/rebuild_time_tests.py``, run by
``test_top_rebuild_time`` of ``dv/tests/test_top_recovery.py`` on the same
build, measure the commit and landing times of section 9 of the
specification when the engine meets a chunk-table word that is
uncorrectable in the engine copy (E) only, so that the tile rebuilds it
from L. A header is offered in every cycle and the output never stalls,
which the tests check at the ports in every measured cycle. Each bad word
is made by a double-bit flip of table 1, taken by the rewrite of an insert,
by a resync or by the shift of a boundary command. The scrubber is off and
no command in between reads the word, so the measured command makes its
first read. The commit time is taken as in ``CommitTimeTest``
and the landing time as in ``LandingTimeTest``. The tests are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``CommitRebuildTimeTest``
     - A commit without a bad word, then commits whose resync meets one bad
       word of tile 0, two words of tile 0 (one written by the previous
       resync and one by the shift of boundary 5000) and one word in each
       tile. With only the uncorrectable cause enabled, ``irq`` must rise
       between the push and the end of ``EPOCH_BUSY``, the error log must
       name a word that took a flip, and every commit must end within 330
       cycles of its push.
   * - ``CommitRebuildCopyTest``
     - The first of those commits, then two inserts into tile 0 with no
       flip armed, a commit, a third insert into tile 0 and a last commit.
       The resync may not rewrite E, so the walk of the first insert may
       report the word again, at most once and at the address the resync
       logged, and the insert must complete ``DONE``. The second insert,
       which walks the word before any resync can overwrite it, and every
       later step must report nothing.
   * - ``LandingRebuildTimeTest``
     - An insert whose rewrite takes the flip, then an insert in the same
       batch whose walk meets the word and reads it again after the
       rebuild, and later an insert whose walk meets two words made as in
       ``CommitRebuildTimeTest``. ``ERR_COUNTS``
       is polled while each insert runs, so every uncorrectable read must be
       reported before the completion of the insert that meets it, and
       every insert must land within 1,200 cycles of its push.

Run alone on one core, ``CommitRebuildTimeTest`` simulates 8,556 cycles in
10.9 s, ``CommitRebuildCopyTest`` 6,697 cycles in 9.2 s and
``LandingRebuildTimeTest`` 7,589 cycles in 9.9 s, counted from the start of
pytest on the existing build. These times were taken before the engine
read kept words again in place of a second walk, and were not taken again.

The figures measured so far by these tests of ``make test`` at 3 tiles and
16 TCAM entries, printed with the prefix ``MEASURED``, are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Measured
     - Limit
   * - Lane metadata rebuild under saturated input and a command stream
       (``MetadataSaturatedBoundTest``)
     - 1,728 cycles from the push of the refused insert
     - 3,324 cycles plus the running command (204 cycles)
   * - Undisturbed rebuild without traffic (``MetadataRestart`` tests)
     - 372 cycles
     - 800 cycles
   * - Rebuild left after a commit, an added boundary, a removed boundary
       and an insert into tile 1
     - 512, 372, 372 and 40 cycles
     - At least 186 after the first three, below 186 after the last
   * - Master rebuild under matching saturated input
       (``MasterRebuildMatchingTest``), with the per-tile resolver slice
     - 224 cycles from the insert's completion
     - 560 cycles
   * - Commit whose resync meets bad E words, under full load
       (``CommitRebuildTimeTest``)
     - 184 cycles for one word of tile 0 and for one in each tile, 200 for
       two words of tile 0, and 168 without a bad word
     - 330 cycles
   * - Landing of an insert whose walk meets bad E words, under full load
       (``LandingRebuildTimeTest``)
     - 354 cycles for one word and 357 for two, and 352 for the insert
       that writes the bad word
     - 1,200 cycles

The following cases are not reached at the top level, for the reasons
given.

* An upset of the active bank's TCAM valid bit. ``ERR_INJECT`` reaches only
  the bank bits that the engine writes, which belong to the shadow bank.
  ``TcamValidBitCommitTest`` makes them active only if its commit flips the
  banks before the repair.
* A restart of the rebuild by an insert or delete that changes the tile.
  While a lane holds a word, every insert into its tile is refused and
  every delete leaves its slot stale, so neither changes the tile.
* A restart by a profile command on the tile. The command clears the tile,
  so the rebuild after it reads no vector and is shorter than half of an
  undisturbed one whether or not it restarted.
* The restore of a poisoned default action from the other bank. A resync
  takes an armed injection of table 13 and leaves the word not written
  since the resync, but no top-level test arms one for a resync. The action
  formatter testbench checks the restore (``default_restore_from_other_bank``
  in ``dv/edge/action_format_tests.py``, at 1 and 12 tiles).
