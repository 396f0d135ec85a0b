.. ===========================================================================
.. known_issues.rst : failing tests, missed targets and open points
.. ===========================================================================

===========================
Driffield-ACL Known Issues
===========================

1 Failing Tests
===============

A test that fails is kept in the suite, listed here with its failure and
reason, and marked as an expected failure in pytest (``strict=False``), so
that it does not stop ``make test`` and is reported as XPASS once it
passes. No test is marked as an expected failure at present. The
``KNOWN_ISSUES`` dictionaries of ``test_engine.py``,
``test_key_extract.py``, ``test_top.py``, ``test_top_recovery.py`` and
``test_top_update.py`` in ``dv/tests`` are empty, and so are
``KNOWN_ISSUES`` and ``FULL_KNOWN_ISSUES`` of ``test_top_errors.py``.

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
     - 0.977 (``ThroughputUpdatesTest``), 0.977 with the scrubber at its
       fastest interval (``ScrubThroughputUpdatesTest``).
       0.933 with denser batches, where 6.7 % of the cycles with a header
       waiting went to maintenance slots (``MaintenanceShareTest``). 0.859
       with batches of stale deletes, inserts into the stale slot, a port
       split, commits and IPv6 gang commands, where the engine was busy in
       99.7 % of 27,502 cycles and 14.1 % of the cycles with a header
       waiting went to maintenance slots, never more than one in four
       cycles (``MaintenanceShareDenseTest``). All in ``make test``.
   * - Insert or delete landing time under full load
     - At most 1,200 cycles
     - 430 cycles worst (``LandingTimeTest``), 360 with the scrubber running
       (``ScrubLandingTimeTest``). An insert whose walk meets a word of E
       that a tile rebuilds lands in 354 cycles, one that meets two such
       words in 357, and the insert that writes the bad word in 352
       (``LandingRebuildTimeTest``). In ``test_engine.py``: 641 cycles for
       a wildcard insert over 30 colliding committed vectors
       (``collision_landing_after_commit``), 1,087 over 62 colliding vectors
       that only the shadow bank holds (``collision_landing_full_chunk``)
       and 1,095 for the plan's worst case of three slot operations for
       each of 63 touched IDs (``landing_plan_worst_case``). The same
       insert over E words under rebuild lands in 1,100 cycles over one
       word (``landing_plan_one_e_rebuild``), 1,101 over words 1 and 127 of
       the source-port chunk (``landing_plan_two_e_rebuilds``), 1,100 over
       its words 0 and 127 (``landing_plan_first_and_last_e_words``), 1,107
       over word 127 of chunks 8 and 9 (``landing_plan_e_words_in_two_chunks``)
       and 1,109 when a word takes a second round of re-reads
       (``landing_plan_second_round``). All in ``make test``.
   * - Commit drain and resynchronization
     - At most 330 cycles
     - At most 168 cycles from the push (``CommitTimeTest``), and at most
       200 cycles when the resync meets one or two words of E that a tile
       rebuilds from L (``CommitRebuildTimeTest``, section 4). Both in
       ``make test``.
   * - Scrub pass at the fastest interval without traffic
     - As stated in section 8.1 of the specification
     - 9,991 cycles at 3 tiles (``ScrubPassTest``). The 1-tile case of
       ``test_scrub.py`` passes against 6,663 cycles. At 12 tiles and 64
       TCAM entries three passes took 25,095 cycles each on average against
       25,099 (``ScrubPassTest``, ``make test-full``).
   * - RTL line coverage
     - At least 90 % of the lines of ``rtl/``, less the files excluded in
       ``dv/coverage/exclusions.txt``
     - 97.15 % (1,841 of 1,895 lines with points), from the tests of ``make
       coverage`` in the CI run on commit 104a4fc confined to two CPUs
   * - RTL branch coverage
     - At least 90 % of the branches of ``rtl/``, less the same files
     - 95.99 % (1,507 of 1,570), from the same run
   * - CI duration
     - ``bash .ci/run`` in at most 30 minutes on 8 cores and at most 90
       minutes confined to two CPUs, both on an idle machine. CI must
       finish within 120 minutes.
     - On a clean clone of commit 104a4fc on an idle 8-core machine,
       ``CI=true taskset -c 0,1 bash .ci/run`` passed in 75.9 minutes and
       9,079 s of CPU time. On all cores (``CI=true bash .ci/run``) 27.1
       minutes and 11,856 s on commit 9b3bffb, before the compiler and
       test-order changes and thirteen 1-tile and eight engine tests; not
       measured on the release sources.
       Stage figures in ``doc/testplan.rst``, section 7.3.
   * - Clock
     - 450 MHz on ASAP7
     - Met before placement on the sources of commit ``aaeed65`` by the
       design timed as one, with 340.4 ps of worst slack, and by every unit
       alone (``make synth``, ``doc/timing.rst`` section 3). Most units have
       changed since that commit, and ``make synth`` has not been run on
       the current sources, so the clock is not shown for them. Placement
       adds wire delay, and the units laid out so far are listed in
       ``doc/layout.rst``.

3 Features Not Yet Built
========================

The features in the following table are specified but not yet built, or
built only in part.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Gate-level check
     - ``make gate`` runs at one tile and 16 TCAM entries only
       (``doc/timing.rst``, section 6). On the netlist of commit
       ``dad38a4`` the reset check from X and ``FiveRuleTest`` passed, and
       the check has not been run on the current sources. The cells are
       simulated from their Liberty functions, because the Icarus compile
       of the ASAP7 Verilog cell models would need more memory still
       (``doc/timing.rst``, section 6.2). Even the Liberty form needs more
       than the 8 GB of a step on a shared machine for each compile
       (section 6.4 there), and the full size has not been simulated.
   * - Layout target
     - ``make pnr`` lays the design out unit by unit at 3 tiles and 16 TCAM
       entries, whole or at reduced sizes (``doc/layout.rst``), and has
       never run its whole list in one call. Each of its 35 runs passed
       alone with the minimum input delay of 32 ps. The engine's own logic
       (4,093 cells, no flop) and the top-level glue (6 cells) have no
       layout, because the flow stops on
       black-box instances without an abstract. Extraction uses one RC
       corner for both timing corners.
   * - Formal under load
     - Every proof of ``make formal`` has a wall-clock limit, and a time-out
       fails the stage (``doc/formal.rst``, section 1). Beside a second
       ``make formal`` and four busy loops the ``fill`` task of
       ``lane_vectors`` came closest to the limit (``doc/formal.rst``,
       section 5.1), so a machine loaded harder than that can still fail
       the stage. Those run times were measured on an earlier lane and have
       not been measured again. CI starts the proofs first and runs the
       tests beside them in the idle scheduling class for this reason.
       Other processes of the machine, outside CI, are not held back, and
       neither is a second CI run.

4 Weaknesses
============

The weaknesses in the following table were found by reasoning or in the
design of the units and are not covered by a failing test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect
   * - Reduced layout configurations
     - The reduced units are tested at the values of ``make pnr``
       (``doc/testplan.rst``, section 3.2), except the TCAM, which is laid
       out at 2 entries and tested at 16 and 64. A tile of 2 chunks cannot count
       more than 9 corrected errors in one cycle, so the report count above
       63 is reached at full size only. The update lane has no testbench of
       its own. At 16 IDs its proofs are
       run instead, and the engine checker bound to it is only linted and
       elaborated, never simulated.
   * - Master record found while another is rebuilt
     - A tile rebuilds one master record at a time. A master record that
       the sweep finds uncorrectable while another record of its tile is
       rebuilt is counted once as uncorrectable, which raises the
       uncorrectable interrupt, and again as corrected when the next pass
       rebuilds it, where one corrected error per record would be
       expected. Section 6.1 of the interface specification describes this
       behaviour, and ``SlotRebuildPairTest`` and the resolver cases of
       ``test_prio_resolve`` check it.
   * - Lookup upset of a record whose rebuild is pending
     - A lookup upset of a record whose master rebuild is pending can be
       reported twice. The repair poisons the record and reports it, and
       the rebuild, which does not check the poison mark, can report it
       again. Section 6.1 of the interface specification logs a record bad
       in both copies only once until it has been written. This was found
       by reasoning and is not tested.
   * - Lookup upset rewritten by the sweep
     - The sweep rewrites every lookup record from the master copy without
       reading it. A lookup upset that the sweep rewrites before the repair
       picks it is removed without a report, so ``ERR_COUNTS`` does not
       count it. At 16 slots this was seen in ``upset_repair_window``
       (``test_prio_resolve_slots_16``, ``make test-full``).
   * - ``make synth-unit`` on a unit without flops
     - The timing step stops (STA-0511) for a unit that holds no flop, such
       as ``dacl_update_decode``, so no Liberty model or abstract is written
       for it. The netlist is written.
   * - Even-weight upsets in flop records (stated limit)
     - Parity cannot see an even number of flipped bits in one record. Until
       the sweep reaches it such a record can give a wrong result without
       the error flag: up to 512 cycles for slot records (503 cycles of
       wrong results measured by ``SweepPeriodTest`` in ``make test``), 515
       for boundaries and 260 for the TCAM at 64 entries.
   * - Three-bit upsets of SECDED words (stated limit)
     - The extended Hamming code corrects one bit and detects two. Three
       flipped bits can decode as a single-bit error and be corrected to a
       wrong word. A three-bit flip of check bits 3 to 1 of the TCAM bank
       bits written by a delete decodes as an error in the valid bit, and
       the repair writes the entry back valid, so the deleted rule matches
       again after the commit, logged only as a corrected error.
   * - Stale bit of rebuilt records
     - The lookup copy has no stale bit, so an invalid master record rebuilt
       from it comes back stale, and a later delete of that slot completes
       as a stale delete instead of ``SLOT_EMPTY``.
   * - ``repair_busy`` and scrub drops
     - ``repair_busy`` is high whenever a chunk's repair logic is busy, not
       only while an E word is rebuilt. A tile scrub write-back is dropped
       for any engine write after the request was taken, which drops some
       safe write-backs. Each chunk remembers only its last poisoned word.
   * - Repeated error reports
     - A lookup or hit that reads an action or counter word between a scrub
       read and its write-back reports the same single-bit error again. An
       uncorrectable action word is counted on every scrub pass.
   * - Counter scrub of an uncorrectable column
     - The column is marked with the counts as read, which are unreliable.
   * - Flop-table repair drops
     - A boundary repair write-back is dropped by any edit of its list in
       either bank, because a restore reads the other bank, and a TCAM
       repair by any engine write. The record is found again, but the
       repair window grows.
   * - Rewrite of an insert over an E rebuild
     - The rewrite of an insert skips a word whose E half it reads
       uncorrectable, and the table sequencer repeats such reads only in
       its copy passes. When the tile is rebuilding that word from L, the
       entry keeps its old ID in both copies. If the fill gave that ID to
       another vector, headers of that chunk value are classified against
       the other vector without the error flag until the tables are
       rewritten. Found by reasoning and not tested.
   * - Insert fill without a free ID
     - An insert whose lane found no free ID in its fill pass would still
       complete ``UNCORRECTABLE`` after its action write, counter clear and
       fill writes. The budget check should leave no such case, but no proof
       covers it (``doc/formal.rst``, section 7).
       ``dacl_update_refusal_checker`` asserts in every simulation of the
       engine that an insert past its budget completes ``DONE``.
   * - TCAM repair while an engine read waits
     - While an engine read waits for the repair of its entry, a single-bit
       upset of another entry can take up to 4 cycles longer to repair
       than the 8 cycles stated for one bad entry.
   * - Boundary repair while an engine read waits
     - Records of an engine read's list with an even-weight upset take the
       repair port in its usual order, together with the bad flags. A
       single-bit upset of a record later in that order can then take 4
       cycles longer to repair for each such record ahead of it than the 4
       cycles stated for one bad record, and headers of its bank get the
       error result for that time. Found by reasoning and not tested.
   * - Written flags under two upsets
     - Every flag that says whether a flop record was written since the
       last resync is held in two flops, one of them inverted, so one upset
       is masked. Upsets of both flops of one flag between an edit and the
       resync still let the resync skip the record, or the repair restore
       the older value of the other bank, with no error flag. An upset that
       makes a flag say written can make the resync copy a bad active record
       over a clean shadow one, or leave an uncorrectable record poisoned
       where it could have been restored. Both give error results and never
       a wrong record.
   * - Boundary restore needs the position
     - Restore boundary names the record by its position. The error log
       holds the address of one uncorrectable record only, so with several
       poisoned records software finds the others by restoring from its own
       copy of the list, where a record without a mark answers
       ``BOUNDARY_PRESENT``.
   * - Macro selection
     - The two RAM wrappers carry the same macro selection functions. A
       shared function would serve both.
   * - Tile walk under saturated input
     - The scrubber's L reads need a slot without a header, so under
       saturated input they wait for engine slots or the starvation guard,
       and the tile walk has no bound unless ``SCRUB_GUARD`` is set.
   * - One held word per lane
     - Each lane holds only the first uncorrectable metadata word it reads.
       A second bad word of the same lane is rebuilt only after it is read
       again following the first rebuild.
   * - Rebuild slots
     - A rebuild reads each signature bit through a vector read in a
       pipeline slot, so while it runs it can take one slot in four cycles
       from headers, with no update active.
   * - Scrub counts of the lane metadata
     - A scrub correction and a rebuild write in the same cycle are counted
       as one corrected error.
   * - Errors of profile words and default actions reported once
     - A profile word or default action is logged when an error appears in
       it and again only after the engine writes it. A word that already
       holds a single-bit error and takes a second flip before the scrub
       walk reaches it is not logged again, although it is then counted by
       the walk as uncorrectable.
   * - Kept words of a walk that meets an E rebuild
     - A walk keeps at most two words of each chunk that it reads
       uncorrectable while the tile reports ``repair_busy``, and reads only
       those again after the rebuild, in at most two rounds. A third such
       word of one chunk, or a word still uncorrectable with the tile busy
       at its second re-read (for example when a scrub of the chunk starts
       between the wait and the round), refuses the command
       (``UNCORRECTABLE`` for an insert, ``DONE_STALE`` for a delete),
       although the tile could rebuild the word.
       Boundary scans still repeat the whole scan, at most twice.
   * - Commit time of a resync that meets an E rebuild
     - The resync holds while a tile rebuilds a word whose active half it
       read uncorrectable, then reads again from that word. Under full load
       without output stall, a resync that meets one bad word of tile 0, or
       one in each of the three tiles, takes 184 cycles, and two words of
       tile 0 give the worst figure of section 2 (``CommitRebuildTimeTest``,
       ``make test``). Each word of one tile added 16 cycles. A resync that
       meets more of them is not measured, so the limit is not shown for
       it.
   * - E half found bad by a resync
     - A resync that reads a half of E uncorrectable copies the value
       corrected from L, but no rewrite is made while a resync runs. The
       half stays bad in E until the next engine read or scrub step of its
       word, which reports and counts the same upset a second time at the
       same address, after which the tile rewrites E from L. Until then the
       value is held correct in L only, so a further upset of the L half
       leaves it bad in both copies. ``CommitRebuildCopyTest`` shows the
       second report (one uncorrectable error at the word the resync
       logged) in the walk of the next insert of the tile.
   * - Vector operations at low load
     - The lane keeps one vector operation outstanding, so without traffic
       it issues one every four cycles rather than one in every slot.
   * - Engine testbench
     - The specification does not give the slot signature constants, so the
       engine testbench checks only that the stored signatures are linear in
       one constant per slot (every stored pair agrees with the pairs before
       it), and picks colliding slots from a copy of the engine's table.
   * - Lane proofs
     - The lane proofs rest on an assumption about the chunk tables, have
       no cover task, bound no fill pass and do not match the lane's
       given-up IDs to the tables. The planted lane bugs fail only an
       induction step, never a trace from reset (``doc/formal.rst``,
       sections 5 and 7).
   * - Rebuild hold without slots
     - Once a rebuild has been pending for 1,024 cycles the command queue is
       held until it ends. Its vector reads need pipeline slots, so while no
       slot is granted the queue stays held, and under saturated input
       commands can wait about 1,300 cycles more behind the rebuild.
   * - Rebuild handover check
     - The rebuild checker fails when a chunk read or vector operation of a
       command is still unanswered on a tile whose ports the rebuild has
       taken. It is a simulation check, run by ``rebuild_handover_gaps`` and
       the rebuild cases of ``test_engine.py`` at 3 tiles, not a proof, and
       it takes the chunk read to be answered in the next cycle.
   * - Rebuild handover under stalls
     - While the pipeline stalls, a command waiting for a paused rebuild to
       hand over the ports waits with it, so its start has no fixed bound
       then.
   * - Rebuild restart per tile
     - An engine write to any chunk table of the rebuilt tile restarts the
       rebuild, also one to a chunk the rebuild does not read.
   * - TCAM valid-bit upset in the active bank
     - The case of the design review in which an upset of the active bank
       gives error results until its repair cannot be made through
       ``ERR_INJECT``, which reaches the shadow bank. ``TcamValidBitCommitTest``
       commits the entry after the injection, and the repair always ends
       before the commit, so no error result was seen.
   * - Coverage figures
     - Verilator gives coverage points only to procedural code, so
       continuous assignments are not in the line figures. lcov's
       consistency check is off, because Verilator can count a line as run
       with none of its branches taken. 107 of the 209 cover-point bins are
       marked unreachable, each with its reason, and the report fails on a
       missed bin that is not marked. A bin hit only by a failing test is
       missed, because a failing test writes no coverage data.
   * - Result backpressure pattern
     - The top-level harness draws the result ``tready`` from an xorshift32
       generator seeded with the CRC-32 of ``result_backpressure:`` and the
       test name. Figures measured under backpressure come from this pattern
       and differ from runs on the earlier Python generator.
   * - Concurrent header sends
     - Headers of sends that overlap in time are queued in call order, one
       send after the other, and are not interleaved entry by entry.
   * - irq rises
     - The testbench takes a rise of ``irq`` from the pin and dates it to
       the next clock edge. A pulse shorter than one cycle would be counted,
       which sampling on the clock edges would miss.
   * - Idle stream writes of the scrubber top-level test
     - ``test_scrubber_top`` runs on the top-level harness build and writes
       idle values to the stream signals, which the harness drives. The
       header FIFO stays empty and the result ``tready`` is never drawn low,
       so no header is offered, but a stream value written by that test is
       not checked against the one the harness drives.
   * - Shared modules in the elaboration
     - ``make elab`` reads the design with the instance caching of
       ``read_slang``, so instances of equal parameters share one module and
       are checked once. The yosys-slang project called module sharing
       experimental when it was added. A sharing failure that ends the read
       with an error fails the target, but two instances whose bodies differ
       and that were still given one module would hide a fault of one of
       them. Latches planted in the 12-tile top alone and in a shared unit
       were both found.
   * - Commits of ``RandomBudgetTest`` without traffic
     - The 150 headers of a round are accepted before the round's batch
       reaches its commit, so every commit of the test is sampled as
       ``top.commit.under_traffic`` ``False`` and the later commands of each
       batch run without lookups. In one run of ``RandomSeedAlder``, 6 of
       its 16 commits had headers accepted while pending. The other random
       tests of three tiles were not examined for this. ``RandomBudgetTest``
       runs in ``make test-full`` only.
   * - Mutants without a killing case
     - One row of ``dv/mutants/mutants.tsv`` survives its test in ``make
       mutants`` and runs as a known survivor, counted as skipped
       (``doc/mutants.rst``, section 5.1). M51 (encoder loop bound) is
       equivalent by ``prove_m51.py``, but both waivers are taken. The rows
       chosen by hand and the row built outside the schema copy (M08) are
       given in sections 3 and 4.1 there.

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
   * - Repair window of flop tables
     - The top-level error tests allow 16 cycles. The unit designs state 4
       (boundaries), 5 (slot records) and 8 cycles (TCAM).
   * - A command whose queued image is uncorrectable
     - Its completion carries the pushed opcode and rule ID.
   * - Scrub step address of a profile bank
     - The bank number (0 or 1) in the address field of the engine walk's
       profile step.

6 Not Yet Tested
================

A chunk-table word bad in both copies is made with
``ERR_INJECT.BOTH_COPIES``, which the tile unit testbench
(``both_copies_injection``), ``ChunkBothCopiesTest`` and the shift and
delete tests of ``poison_tests.py`` use at the top level. The hold and the
poisoned write of the boundary shifts are reached by no test, because the
scan before a shift refuses a boundary command whose port chunk reads
uncorrectable. ``OneCopyShiftEngineTest`` checks only that an uncorrectable
read of the engine copy is logged, which the scan before the shift also
makes, so it does not show that the shift met the bad half.

The re-reads of E words kept by a walk are tested by the landing cases of
``test_engine.py`` (``doc/testplan.rst``, section 8.2), with one or two
kept words in one chunk, kept words in two chunks and a second round. The
refusal cases of the same file reach the refusals. A third kept word of one
chunk refuses an insert (``refusal_by_third_kept_word``) and a delete
(``delete_refused_over_kept_words``), and a word still answered
uncorrectable with ``repair_busy`` high at its second re-read refuses an
insert (``refusal_after_second_round``). That word is reached only because
a word whose active half alone is bad keeps the chunk rebuilding during the
walk, so the first round starts the rebuild of the first kept word and not
of the second. The three cases check that the command ends after its last
round without a vector port request. A refusal by a walk read answered
uncorrectable with ``repair_busy`` low, or by a lane metadata load, takes
the same path in ``dacl_update_vector_cmd``, but no case checks its vector
port. Repeated boundary scans, and a refusal by a word bad in both copies,
which a re-read answers uncorrectable with ``repair_busy`` low, are not
covered by these cases. Whether the lanes are loaded again is not visible
at the ports of the engine harness, so ``dacl_update_cmd_checker`` asserts
it. The testbench dates a round from the reads it sees, so when only one
lane re-reads in a round, a lane that reads its second kept word first
cannot be told apart from one that keeps the order.

A delete whose fill pass meets an uncorrectable read goes on to the
rewrite and completes with ``DONE_STALE``. Specification 6.3 counts an
uncorrectable read of the vector phase among those that leave every table
unchanged, and no case checks what the rewrite of such a delete writes.
This was found by reading ``dacl_update_vector_cmd`` and has not been
tested.

The lane metadata rebuild bound under saturated lookup input (3,324 cycles)
is tested by ``MetadataSaturatedBoundTest``, with modify actions on tile 1
kept four commands deep in the queue. Of the commands that restart a paused
rebuild, a commit (``MetadataRestartCommitTest``, and
``lane_metadata_rebuild_restarted`` in ``test_engine.py``), an added
boundary (``MetadataRestartAddBoundaryTest``) and the removal of an unused
boundary (``MetadataRestartRemoveBoundaryTest``) are tested, and
``MetadataRestartOtherTileTest`` shows that an insert into another tile
keeps the progress. A restart by an insert or delete that changes the tile,
or by a profile command on the tile, is not tested, for the reasons given
in section 9.5 of the test plan.

An uncorrectable record that was not written since the last resync can be
made through ``ERR_INJECT`` only for the source-port boundary count, the
tile profiles and the default action, whose resync writes take an
injection. Its restore from the other bank is tested at the top level for
the count (``BoundaryShadowRestoreTest``, ``BoundaryActiveRestoreTest``)
and the profiles (``ProfileRestoreTest``). The restore of the default action
is tested only in the action formatter testbench
(``default_restore_from_other_bank``), and the restore of TCAM bank bits
from the other bank only in ``tcam_tests.py``. The full-size tests other
than ``FullSizeMergeTest`` and ``FullSizeRandomSeedElm`` run under ``make
test-full``, outside CI.

The cycles in which the logs, ``IRQ_STATUS`` and ``ERR_COUNTS`` take an
error (interface specification, section 6.1) are taken from the RTL, and no
test checks them.
