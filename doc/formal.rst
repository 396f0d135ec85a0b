.. ===========================================================================
.. formal.rst : formal properties, proof harnesses and results
.. ===========================================================================

============================
Driffield-ACL Formal Proofs
============================

1 Method
========

Three units carry the properties that simulation misses most easily: the
result queue of ``dacl_action_format`` (order, nothing lost or duplicated),
the commit sequence of ``dacl_epoch_ctrl`` (no bank resync while a header of
that bank is in flight, bounded progress) and the vector allocation and
reference counts of ``dacl_update_lane``. Each unit is proved inside a
harness module in ``dv/formal/`` that drives it from free inputs, models the
neighbouring units by assumptions and holds the properties. SymbiYosys reads
the sources with ``read_slang``. Every formal property is an immediate
assertion, because the Yosys flow takes no sequence operators. The same
properties are written again as concurrent SVA in
``dv/formal/dacl_formal_sva.sv`` and ``dv/formal/dacl_formal_sva_lane.sv``,
bound to the same modules and run in Verilator (section 6).

A proof is unbounded when it is done by ``abc pdr`` or by k-induction. A
bounded result states its depth. A failed, undecided or timed-out task is a
failure of ``make formal``. Every task has a time limit of 900 seconds.

The harness files are listed in the following table.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dacl_action_format_formal.sv``
     - Action unit, tracked result token, queue bounds
   * - ``dacl_epoch_ctrl_formal.sv``
     - Epoch controller, in-flight header queue, ingress and engine models
   * - ``dacl_update_lane_formal.sv``
     - Update lane, engine phase model, vector port model
   * - ``dacl_ram_sp_free.sv``, ``dacl_ram_1r1w_free.sv``
     - RAM wrappers whose read data is free in every cycle
   * - ``action_order.sby``, ``epoch_drain.sby``, ``lane_vectors.sby``
     - Proof and cover tasks
   * - ``lane_vectors_16.sby``
     - The lane tasks at 16 IDs (section 4)
   * - ``run_formal.py``
     - Runs every task and the planted bugs of section 5
   * - ``dacl_formal_sva.sv``, ``dacl_formal_sva_tb.sv``
     - Concurrent twins of sections 2 and 3 and their random testbench
   * - ``dacl_formal_sva_lane.sv``
     - Concurrent twins of section 4

2 Result order
==============

The action unit is proved with ``NumTiles = 1`` and ``TcamEntries = 1``. Its
action RAM is replaced by ``dacl_ram_sp_free.sv``, whose read data is free,
so the proof covers every content of the RAM. ``pipe_en`` is connected to
``action_unit_pipe_en`` as in ``dacl_top``, and ``m_axis_res_tready`` and
every other input are free.

Order is proved by a tracked token. The solver may mark any one header as it
enters at p19 (``pipe_en`` and ``hdr_valid`` high) by setting bit 7 of its tag
epoch, and the harness counts the headers that entered before it and have
not yet left (``ahead``). When the marked result leaves, ``ahead`` must be
zero, and every result leaving while ``ahead`` is zero must be the marked
one. A new token may be marked once the previous one has left. Because the
token is chosen freely, this holds for every header, so no result is
reordered, dropped or duplicated.

The properties are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_no_phantom``
     - A result leaves only while some entered header has not left
   * - ``a_token_in_turn``
     - A leaving result is the token exactly when no earlier header is left
   * - ``a_none_lost``
     - Headers entered and not left equal the valid p20 and p21 stages plus
       the queue count, also while ``pipe_en`` is low
   * - ``a_held_bound``
     - At most 6 headers are held (2 stages and 4 queue entries)
   * - ``a_token_progress``
     - The token leaves no later than its sixth cycle with ``tready`` high
       after entry

The bound of ``a_token_progress`` is the smallest that holds. With 4 in its
place the proof fails.

3 Epoch drain and commit progress
=================================

The harness models the pipeline between ingress and action unit as a queue
of bank bits with room for 4 headers. A header is accepted in any cycle with
room and takes bit 0 of ``epoch_ingress_active``. Headers retire in
acceptance order after any delay, and ``action_epoch_retire_bank`` is the
bank of the oldest one. The ingress answers ``epoch_ingress_flip`` with
``ingress_epoch_flip_done`` one cycle later. The engine holds
``engine_epoch_commit_req`` until ``epoch_engine_commit_done`` and answers a
resync with ``engine_epoch_resync_done`` after one cycle or more.

The properties are listed in the following table. The progress properties
are proved in a separate task in which no header is accepted and the engine
answers a resync within ``ResyncLimit`` = 300 cycles, the bound of the
specification.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_resync_after_drain``
     - When ``epoch_engine_resync_start`` is pulsed, no header of the shadow
       (old) bank is in flight
   * - ``a_resync_pulses_agree``
     - ``epoch_unit_resync`` equals ``epoch_engine_resync_start``
   * - ``a_flip_after_resync``
     - A flip never occurs between a flip and the end of its resync
   * - ``a_resync_owed_busy``
     - ``epoch_regs_busy`` stays high from a flip until its resync ends
   * - ``a_own_cycles``
     - At most 4 busy cycles of a commit are spent outside the wait for
       old-bank headers and for the engine's resync
   * - ``a_done_in_time``
     - Progress task: ``epoch_engine_commit_done`` comes only in the second
       busy cycle, two cycles after the request is seen in idle
   * - ``a_done_before_drain``
     - Progress task: a commit busy for more than two cycles has had its
       ``epoch_engine_commit_done``
   * - ``a_idle_in_time``
     - Progress task: ``epoch_regs_busy`` falls after at most
       ``ResyncLimit`` + 4 cycles

The progress task also proves five step lemmas that relate the busy age to
the controller state (``a_flip_age``, ``a_drain_age``, ``a_pending_state``,
``a_resync_age``, ``a_resync_limit``). Without them ``abc pdr`` does not
converge on the counter of ``ResyncLimit`` cycles. The bound of ``a_own_cycles`` is the
smallest that holds, and 3 fails.

4 Vector allocation and reference counts
========================================

The update lane is proved at ``LaneTiles = 1``, the smallest value it
takes. Its ID count ``LaneIds`` defaults to the 64 vector IDs of the
package, and the reference count width and the 256 entries of a chunk table
are package constants, so ``lane_vectors.sby`` proves the working set at
full size. ``lane_vectors_16.sby`` runs the same three tasks at
``LaneIds = 16``, the size of the lane's layout run. It is not part of
``make formal`` and runs under ``make test-full`` by
``dv/tests/test_reduced.py`` (``doc/testplan.rst``, section 3.2). The
metadata RAMs are replaced by ``dacl_ram_1r1w_free.sv``, so a load
may bring any counts and signatures.

The harness models the engine as a sequence of phases: a load, then either a
walk followed by the vector phase, a boundary adjust, or a profile clear,
and then a write-back or a discard. A walk refused by a read error is
discarded without a vector phase. A vector phase that the lane ends
without a read error may be followed by one fill pass (``engine_lane_vec_fill``)
before the rewrite, and the harness then waits for the lane's done again. A
resync runs on its own. At most one strobe is raised per cycle, except that
a profile clear comes with its write-back. The shadow bank, target, slot and
slot signature hold from the load to the end of the write-back. The greedy
flag (``engine_lane_greedy``) is free at the fill strobe, must be set there
when the lane failed the budget, and holds until the write-back. The key
inputs, the scrub inputs and the rebuild inputs are free in every cycle. The
vector port takes a presented operation in any cycle and answers it once,
at least two cycles later, with free response bits.

The chunk-table entries that the counts stand for are held in the tile, not
in the lane, so the harness cannot count them. What they give the lane is
assumed instead: a table write or an adjust never takes a count below zero
or above 256. With that assumption the properties in the following table
are proved.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_write_free_id``
     - A ``VEC_WRITE`` is taken only for an ID other than 0 that the active
       bank does not reference and that no earlier allocation of the command
       holds. In the vector phase the shadow bank must not reference it
       either. In the fill pass it may instead be an ID given up by the
       command (no entry keeps it and no pair is remapped to it) that no
       pending pair still has to read, and in a partial purge only one whose
       lowest entry comes no later than the pair's in purge order
   * - ``a_count_moves``
     - From one cycle to the next, the counts of both banks change exactly by
       the references moved by the lane's own table writes (one from the old
       ID read by the rewrite, one to the written ID) and by an adjust (one
       from its ``dec`` ID to its ``inc`` ID). Cycles with a metadata load or
       a profile clear are excluded
   * - ``a_write_from_rewrite``
     - A table entry is written only from a rewrite read without an
       uncorrectable error, and only with an ID different from the old one
   * - ``a_change_agrees``, ``a_old_agrees``, ``a_new_agrees``
     - The count update uses the same entry, old ID and new ID as the table
       write

``a_count_moves`` is checked for one ID (``watch_id``), which the solver
chooses freely and then holds, so the property holds for every ID. A check
of all 128 counts at once made the induction step several times slower
under the same load.

Because every table write moves one reference and an adjust moves one, the
total of a bank's counts stays at the value loaded or set by a profile clear
(256). This last step is arithmetic and is not a solver result. The lemmas
``a_meta_quiet``, ``a_counts_still``, ``a_wait_agrees``, ``a_one_request``,
``a_request_waits``, ``a_write_pending``, ``a_write_id_free``,
``a_vec_in_phase``, ``a_filled_phase``, ``a_fill_in_phase``,
``a_no_chain_in_fill``, ``a_alloc_in_phase`` and ``a_free_fresh`` tie the
harness phase to the lane state so that k-induction closes. They are
assertions and are proved with the rest. ``a_ids_in_lane`` holds every ID
of the lane below ``LaneIds``, which the proofs at 16 IDs need.

4.1 Fill pass
-------------

The harness records every pair (an ID with the slot bit set or cleared) that
the vector phase defers and every pair that the command resolves, by a remap
or by keeping its ID. The vector port answers with free bits, so a fill
read may be answered uncorrectable. In the fill of an insert
(``engine_lane_match_en`` set) the pair of such a ``VEC_READ_SET`` keeps
its ID and counts as resolved. The ``fill`` task proves the properties in the
following table on top of those of the ``vectors`` task.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_defer_once``
     - A pair is deferred at most once in a command
   * - ``a_resolve_once``
     - A pair is resolved at most once in a command
   * - ``a_deferred_in_fill``
     - A deferred pair is resolved only in the fill pass
   * - ``a_vector_complete``
     - A vector phase that ends without a read error leaves no touched pair
       that is neither resolved nor deferred
   * - ``a_fill_complete``
     - A fill pass that ends without a read error or a failure has resolved
       every deferred pair
   * - ``a_partial_never_fails``
     - A greedy fill pass (partial purge) never ends in a failure

The lemmas ``a_next_fresh``, ``a_pair_pending``, ``a_chain_apart``,
``a_chain_no_room``, ``a_chain_pending``, ``a_resolved_left``,
``a_walk_in_phase``, ``a_loaded_clean``, ``a_deferred_agrees``,
``a_fill_pending``, ``a_fill_uncounted``, ``a_fill_checked`` and
``a_vector_checked`` relate the recorded pairs to the lane's touched and
deferred masks and to its next-pair look-ahead. ``a_reread_in_phase`` and
``a_keep_in_phase`` hold the re-read of kept walk words to the loaded
phase (section 5).

5 Results
=========

The results of ``make formal`` in the CI run on commit 104a4fc
(``doc/testplan.rst``, section 7.3) are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit
     - Engine
     - Depth
     - Result
   * - ``action_order.sby prove``
     - ``dacl_action_format``
     - abc pdr
     - Unbounded
     - Pass
   * - ``action_order.sby cover``
     - ``dacl_action_format``
     - smtbmc yices
     - 20
     - Pass (token leaving after 5 earlier headers, step 13)
   * - ``epoch_drain.sby drain``
     - ``dacl_epoch_ctrl``
     - abc pdr
     - Unbounded
     - Pass
   * - ``epoch_drain.sby progress``
     - ``dacl_epoch_ctrl``
     - abc pdr
     - Unbounded
     - Pass
   * - ``epoch_drain.sby cover``
     - ``dacl_epoch_ctrl``
     - smtbmc yices
     - 24
     - Pass (resync with 4 headers in flight, second commit, slow resync)
   * - ``lane_vectors.sby counts``
     - ``dacl_update_lane``
     - smtbmc bitwuzla, k-induction
     - Unbounded (k = 3)
     - Pass
   * - ``lane_vectors.sby vectors``
     - ``dacl_update_lane``
     - smtbmc bitwuzla, k-induction
     - Unbounded (k = 4)
     - Pass
   * - ``lane_vectors.sby fill``
     - ``dacl_update_lane``
     - smtbmc bitwuzla, k-induction
     - Unbounded (k = 3)
     - Pass

The depth k of a lane task is the length of its base case from reset and of
the induction window. The induction steps of the counts and fill tasks
close with two assumed cycles, so k = 3 gives an unbounded result. The
vectors task needs k = 4, because the re-read of a kept walk word takes
three cycles from its strobe to the lane's register stage, and at k = 3 its
induction step starts inside that pipeline with a pool that no reachable
state holds. The harness assumes that the engine changes no phase while a
round of re-reads is in flight and never starts the vector phase in the
cycle of an answer that keeps a word, and asserts that the re-read pipeline
is empty outside the loaded phase (``a_reread_in_phase``) and that no word
is kept outside the loaded and idle phases (``a_keep_in_phase``). A larger
k would only lengthen the base case, which cannot reach a command within
the 128 cycles of the lane's metadata initialization.

The planted bugs in the following table are deliberate test bugs. Each is
applied by ``run_formal.py`` to a copy of one RTL file under
``build/formal/mutants/`` and never to the product, and the named proof
task must fail on the copy.

.. list-table::
   :header-rows: 1

   * - Bug
     - Change
     - Failed property
   * - ``queue_overfill``
     - ``action_unit_pipe_en`` stays high with the queue full
     - ``a_held_bound``
   * - ``head_skip``
     - The queue head advances by two on a pop
     - ``a_token_in_turn``
   * - ``push_while_stalled``
     - A result is pushed while ``pipe_en`` is low
     - ``a_none_lost``
   * - ``resync_wrong_bank``
     - The drain watches the active bank instead of the old one
     - ``a_resync_after_drain``
   * - ``resync_not_awaited``
     - The controller leaves resync without ``engine_epoch_resync_done``
     - ``a_resync_owed_busy``
   * - ``drain_stuck``
     - The drain never ends
     - ``a_drain_age``
   * - ``free_ignores_alloc``
     - An ID allocated earlier in the command still counts as free
     - ``a_write_id_free`` (induction step)
   * - ``count_keeps_old``
     - The old ID of table entry 1 is not decremented
     - ``a_count_moves`` (induction step)
   * - ``reuse_while_pending``
     - The fill pass reuses a given-up ID that a pending pair still has to
       read
     - ``a_write_id_free`` (induction step)
   * - ``fill_drops_clear``
     - The fill strobe drops the deferred pairs whose slot bit is cleared
     - ``a_fill_pending`` (induction step)

The four lane bugs are shown by a failed induction step (``UNKNOWN``), not by
a trace from reset, because such a trace must first pass the lane's
metadata initialization and a trace of that length was not reached in the
time limit. For the same reason ``run_formal.py`` runs only the induction
step on them (``smtbmc --induction``). The base case, at depth 3 or 4
from reset, cannot reach a command and so cannot fail.

5.1 Run times
-------------

Every task runs as one single-threaded SymbiYosys job, and ``make formal``
runs as many at a time as there are cores. The wall-clock seconds of each
task in two runs of ``make formal`` on an 8-core machine are listed in the
following table. In the first run the machine was shared with other builds
(one-minute load average 19.8 at the end). In the second run a further
``make formal`` and four busy loops ran beside it (load average 23.8 at the
end). Both runs were made on the sources of commit ``d63acd4``. The action
unit, the update lane and the lane harness have changed since, among other
things by the split of the lane's next-pair search, the re-read of kept
walk words and k = 4 for the vectors task, and the run times have not been
measured again.

.. list-table::
   :header-rows: 1

   * - Task or planted bug
     - Shared machine (s)
     - Loaded machine (s)
   * - ``action_order.sby prove``
     - 35
     - 70
   * - ``action_order.sby cover``
     - 18
     - 48
   * - ``epoch_drain.sby drain``
     - 26
     - 57
   * - ``epoch_drain.sby progress``
     - 31
     - 74
   * - ``epoch_drain.sby cover``
     - 5
     - 10
   * - ``lane_vectors.sby counts``
     - 281
     - 583
   * - ``lane_vectors.sby vectors``
     - 275
     - 563
   * - ``lane_vectors.sby fill``
     - 304
     - 731
   * - planted bug ``queue_overfill``
     - 14
     - 30
   * - planted bug ``head_skip``
     - 18
     - 31
   * - planted bug ``push_while_stalled``
     - 19
     - 35
   * - planted bug ``resync_wrong_bank``
     - 8
     - 19
   * - planted bug ``resync_not_awaited``
     - 10
     - 15
   * - planted bug ``drain_stuck``
     - 10
     - 17
   * - planted bug ``free_ignores_alloc``
     - 224
     - 449
   * - planted bug ``count_keeps_old``
     - 216
     - 435
   * - planted bug ``reuse_while_pending``
     - 255
     - 604
   * - planted bug ``fill_drops_clear``
     - 248
     - 531

The lane tasks spend most of their time in elaboration and in the induction
step, and both stretch with the load. ``a_count_moves`` watches one ID
(section 4) and the planted lane bugs skip the base case and write no VCD,
which keeps the lane tasks within the limit under load. The ``fill`` task
has the least margin in the loaded run. Neither run had the test stage of
``.ci/run`` beside it.

6 Concurrent twins
==================

``dv/formal/dacl_formal_sva.sv`` holds every property in the tables of
sections 2 and 3 but ``a_done_before_drain`` as a concurrent assertion,
with the same tracking logic, in checker modules bound to
``dacl_action_format`` and ``dacl_epoch_ctrl``. The environment
rules of the harnesses appear there as ``assume property`` statements, which
Verilator checks like assertions. The twin of ``a_idle_in_time`` applies
only to commits in which no old-bank header is in flight after the flip and
the engine answers within ``ResyncLimit``. The testbench
``dacl_formal_sva_tb.sv`` drives both units for 100,000 cycles with random
traffic, backpressure in phases of 500 cycles, commits and resync delays of
1 to 24 cycles. It fails unless at least 100 tokens left, a token left from
behind 4 held headers, 20 commits completed, one resync waited for a drain
and the pipeline stalled.

``dv/tests/test_formal_sva.py`` builds the testbench with
``verilator --binary --assert`` and runs it with three seeds. It then builds
it once for each of the six planted bugs of section 5 in the action unit
and the epoch controller and requires a twin assertion to fail. In a run of
``python3 -m pytest dv/tests/test_formal_sva.py`` on the current sources
every seed passed, and every planted bug tripped the twin of the property
that fails in its proof, except ``drain_stuck``, whose proof fails on the
lemma ``a_drain_age`` and which trips ``a_own_cycles``.

The lane properties are written again in ``dv/formal/dacl_formal_sva_lane.sv``
and bound to ``dacl_update_lane``. They are built into the update engine
testbench (``dv/engine``, 3 tiles) and check the 16 engine cases named in
``LANE_TWIN_CASES`` of ``dv/tests/test_engine.py``, which hold the twins
on; the other cases turn them off. How many allocations and table writes
the twins saw was not measured. The planted lane bug ``free_ignores_alloc``
was run once on a copy against ``ipv4_inserts_and_purge`` in this build,
and a checker of the engine stopped the run before a twin fired, so the
twins have not been shown to catch a planted bug. The twin of
``a_write_free_id`` allows any ID that only the shadow bank references once
the fill pass has begun, so it is weaker than the proved statement of
section 4, and the fill properties of section 4.1 have no twins.

7 Limits
========

The lane proofs rest on the table assumption of section 4. That every count
equals the number of chunk-table entries holding its ID, across both banks
and through the resync of the metadata RAM, is not proved, because the
tables are in the tile and the metadata words are in a RAM that the proofs
leave free. The lane tasks have no cover task, so the phase and port
assumptions are not shown to leave a reachable command from reset. A wrong
assumption could make a lane proof pass without meaning. The planted bugs
only show that the properties depend on the lane logic they name.

The fill properties use the lane's own record of which IDs the command gives
up (entries kept, remap targets), so they do not show that this record
matches the tables. That a fill pass after a budget check that passed never
fails, that the fill pass of an insert never ends with a read error, and a
bound on the length of a fill pass, are not proved.

The action RAM and the lane metadata RAMs are free in the proofs, so no
property depends on stored data. The epoch harness holds at most 4 headers
in flight, and the twin testbench holds up to 40.

8 Running
=========

``make formal`` runs ``dv/formal/run_formal.py``, which runs every task of
section 5 and every planted bug, the lane tasks and lane bugs first in the
order of their run times in section 5.1. ``dv/tests/test_formal_sva.py``
runs with ``make test``. Work folders go to ``build/formal/``. The script
prints one line per task with its status and wall-clock seconds, the
one-minute load average at the end, and ``formal: PASS`` or
``formal: FAIL`` with the number of failures. The lane tasks write no counterexample VCD, because writing one took
minutes on a loaded machine. The Yosys witness file (``.yw``) in the
engine folder holds the trace instead.
