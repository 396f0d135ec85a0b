.. ===========================================================================
.. mutants.rst : deliberate RTL faults and the tests that catch them
.. ===========================================================================

=============================
Driffield-ACL Mutant Testing
=============================

1 Mutants
=========

The unit tests are measured against one-line faults planted in the RTL: 30
for the units of the first build and two for the scrubber.
Every mutant is a deliberate test bug. It is applied only to a copy of the
source tree under ``build/mutants/<id>/`` and never to the product, and the
table ``dv/mutants/mutants.tsv`` holds every mutant as its file, the line
number at draw time, its kind (control or data), the old and new text of the
line and the pytest node ID of the test that must catch it.

Half of the mutants (15) are placed in control logic. A line counts as
control when its code contains ``if``, ``else``, ``case``, a state, an
enable, a valid, a ready, a request, a grant or a reset. Every other line
counts as data.

2 Drawing
=========

Lines are drawn by ``dv/mutants/draw.sh`` for one unit file at a time, with a
number of control lines, a number of data lines and the test to name. The
script lists every candidate line of the file, shuffles the list with
``shuf`` and takes the first lines of each kind that are not yet in the
table. The random source is the module name repeated (``yes dacl_ingress``
for ``rtl/dacl_ingress.sv``), so a draw can be repeated from the same
source. Rows are only ever appended, and a later draw for the same file takes
the next lines of the same order.

A candidate line is a line of code, outside the port list and the parameter
and type declarations, that matches one of the operators in the following
table. The operators are tried in order and the first one found in the line
is applied at its first occurrence. The left side of a nonblocking
assignment is never changed, so its ``<=`` is never taken for a comparison.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30

   * - Order
     - Old text
     - New text
   * - 1
     - ``==``
     - ``!=``
   * - 2
     - ``!=``
     - ``==``
   * - 3
     - ``&&``
     - ``||``
   * - 4
     - ``||``
     - ``&&``
   * - 5
     - ``<=`` (comparison)
     - ``<``
   * - 6
     - ``>=``
     - ``>``
   * - 7
     - ``<``
     - ``<=``
   * - 8
     - ``>``
     - ``>=``
   * - 9
     - ``+ 1``
     - ``- 1``
   * - 10
     - ``- 1``
     - ``+ 1``
   * - 11
     - ``&`` (binary)
     - ``|``
   * - 12
     - ``|`` (binary)
     - ``&``
   * - 13
     - ``^`` (binary)
     - ``|``
   * - 14
     - ``1'b0``
     - ``1'b1``
   * - 15
     - ``1'b1``
     - ``1'b0``
   * - 16
     - ``!``
     - removed
   * - 17
     - ``~``
     - removed

3 Shares
========

A unit's share is drawn once its own unit tests pass. Where a share covers
several files, each kind is spread over the files in order of their number
of candidate lines of that kind. The shares are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - File
     - Control
     - Data
     - Test
   * - ``dacl_ingress.sv``
     - 1
     - 1
     - ``test_ingress.py::test_ingress``
   * - ``dacl_key_extract.sv``
     - 2
     - 1
     - ``test_key_extract.py::test_key_extract``
   * - ``dacl_epoch_ctrl.sv``
     - 1
     - 1
     - ``test_common.py::test_epoch_ctrl``
   * - ``dacl_ram_sp.sv``
     - 1
     - 0
     - ``test_common.py::test_ram``
   * - ``dacl_secded_dec.sv``
     - 0
     - 1
     - ``test_common.py::test_secded``
   * - ``dacl_port_range.sv``
     - 1
     - 1
     - ``test_edge.py::test_port_range``
   * - ``dacl_tcam.sv``
     - 1
     - 1
     - ``test_edge.py::test_tcam``
   * - ``dacl_action_format.sv``
     - 1
     - 1
     - ``test_edge.py::test_action_format``
   * - ``dacl_counters.sv``
     - 1
     - 1
     - ``test_edge.py::test_counters``
   * - ``dacl_regs.sv``
     - 1
     - 1
     - ``test_host.py::test_host_regs_sim``
   * - ``dacl_cmd_queue.sv``
     - 1
     - 1
     - ``test_host.py::test_host_regs_sim``
   * - ``dacl_tile.sv``
     - 1
     - 1
     - ``test_tile.py::test_tile``
   * - ``dacl_chunk_table.sv``
     - 0
     - 1
     - ``test_tile.py::test_tile``
   * - ``dacl_prio_resolve.sv``
     - 1
     - 1
     - ``test_tile.py::test_prio_resolve``
   * - ``dacl_update_engine.sv``
     - 1
     - 1
     - ``test_engine.py::test_engine``
   * - ``dacl_update_lane.sv``
     - 1
     - 1
     - ``test_engine.py::test_engine``
   * - ``dacl_scrubber.sv``
     - 1
     - 1
     - ``test_scrub.py::test_scrubber``

4 Running
=========

``make mutants`` runs ``dv/mutants/run.py`` over the whole table, and a list
of IDs can be given to run part of it. For each mutant the script copies the
tree without ``build/``, checks that the old text is still on its line,
applies the change to the copy and runs the named test there with its own
``DACL_BUILD``. Whitespace is ignored in the comparison, and a line that has
moved is still used when its old text occurs exactly once in the file.

A row names a whole test or one of its cases (a pytest node ID with its
parameter). The four rows of the update engine name the engine testbench
case that kills them, because a row that names the whole testbench runs
its cases one after another until one fails, each on the mutated build.
No row names a top-level test. The four engine rows mutate
``dacl_update_cmd.sv``, ``dacl_update_engine.sv`` and
``dacl_update_lane_vector.sv``, and no unit testbench smaller than the
engine testbench contains these units, so these rows keep their engine
cases.

The cases of the named test run in collection order, each in a pytest
process of its own. The first case makes the build of the row, and the
further cases start once that build is made, at most ``--row-jobs`` of them
at a time. A row stops at its first failing case, and its cases that are
still running are stopped. With ``--jobs N`` the script runs at most N test
processes at a time over all rows, each row in its own copy and build
folder, and still prints the results in table order. Every build draws its
compile jobs from one make jobserver of ``--build-jobs`` slots. The
wall-clock limit of a row (``--timeout``, 900 s unless given) counts only
while a case of the row runs. The verdicts are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Verdict
     - Condition
     - Counted as
   * - killed
     - A testbench check or cycle watchdog raised ``AssertionError``, or a
       bound checker assertion stopped the simulation
     - passed
   * - survived
     - The test passed
     - failed
   * - build error
     - Verilator or the C++ build failed
     - failed
   * - timeout
     - The wall-clock limit expired
     - failed
   * - line gone
     - The old text is not on its line and not found once in the file
     - failed
   * - error
     - The test failed in any other way
     - failed

The script prints one line per mutant and ends with ``N passed, M failed,
K skipped``, where passed counts the killed mutants, skipped the survivors
whose row carries a waiver with its reason, and failed every other mutant.
It exits non-zero when any mutant is failed. The table allows at most two waivers. A row leaves
the table only when it does not build or its line is gone.

5 Results
=========

The results below come from one pass of ``python3 dv/mutants/run.py
--jobs 3 --build-jobs 2 --timeout 2400`` over the whole table on a clean
copy of the repository, with the fixed seeds of ``dv/sim.py``. M13 then left
the table, because its line is no longer unique after the TCAM was
restructured, and M31 was drawn for the TCAM's control share and run alone.
Every row is killed except M08, which is proved equivalent (section 6). The
verdict and the first failure reported for each mutant are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 10 46

   * - ID
     - Line at draw time
     - Kind
     - Verdict
     - First failure
   * - M01
     - ``dacl_ingress.sv:78``
     - control
     - killed
     - checker dacl_ingress.u_ingress_checker.assume_beat_held
   * - M02
     - ``dacl_ingress.sv:144``
     - data
     - killed
     - checker dacl_ingress.u_ingress_checker.assert_seq_step
   * - M03
     - ``dacl_key_extract.sv:195``
     - data
     - killed
     - directed_ext_beyond_valid: 40 mismatches, first: statistics for ...
   * - M04
     - ``dacl_key_extract.sv:205``
     - control
     - killed
     - checker dacl_key_extract.u_key_extract_checker.assert_tag_delay
   * - M05
     - ``dacl_key_extract.sv:551``
     - control
     - killed
     - directed_icmp: 3 mismatches, first: fields for icmp/echo_request/junk (n 42, in_port 0, ...
   * - M06
     - ``dacl_epoch_ctrl.sv:62``
     - data
     - killed
     - checker dacl_epoch_ctrl.u_checker.g_bank[0].a_no_overflow
   * - M07
     - ``dacl_epoch_ctrl.sv:105``
     - control
     - killed
     - commit_flip_timing: cycle 0: got {'active': 0, 'flip': 0, 'shadow_bank': 1, 'resync': 0, ...
   * - M08
     - ``dacl_ram_sp.sv:95``
     - control
     - equivalent
     - Proved equivalent with eqy (section 6)
   * - M09
     - ``dacl_secded_dec.sv:62``
     - data
     - killed
     - clean_words: clean word 0x3 flagged
   * - M10
     - ``dacl_port_range.sv:223``
     - data
     - killed
     - edit_operations: op 2 field 0 value 1 hi 0: {'valid': 1, 'present': 0, 'full': 0, ...
   * - M11
     - ``dacl_port_range.sv:41``
     - control
     - killed
     - edit_operations: op 0 field 0 value 0 hi 65535: {'valid': 1, 'on_boundaries': 1, ...
   * - M12
     - ``dacl_tcam.sv:360``
     - data
     - killed
     - error_injection: []
   * - M14
     - ``dacl_action_format.sv:322``
     - data
     - killed
     - random_traffic: [{'address': 8191, 'table_id': 7, 'uncorrectable': 1, 'correctable': 0}, ...
   * - M15
     - ``dacl_action_format.sv:189``
     - control
     - killed
     - latency_and_rate: assert 0 >= 290
   * - M16
     - ``dacl_counters.sv:411``
     - data
     - killed
     - back_to_back: [{'address': 7, 'table_id': 8, 'uncorrectable': 0, 'correctable': 1}, ...
   * - M17
     - ``dacl_counters.sv:80``
     - control
     - killed
     - back_to_back: init_done after 0 cycles
   * - M18
     - ``dacl_regs.sv:205``
     - data
     - killed
     - test_staging_strobes: read 0x100 after strobed writes: got 0x8425cd09, expected 0x11bd40ca
   * - M19
     - ``dacl_regs.sv:533``
     - control
     - killed
     - test_reset_values: read 0x000 after reset: got 0x00000000, expected 0x4441434c
   * - M20
     - ``dacl_cmd_queue.sv:215``
     - control
     - killed
     - checker dacl_host_harness.u_cmd_queue.u_checker.g_queue[0].a_head_valid_level
   * - M21
     - ``dacl_cmd_queue.sv:218``
     - data
     - killed
     - checker dacl_host_harness.u_cmd_queue.u_checker.g_queue[0].a_head_valid_level
   * - M22
     - ``dacl_tile.sv:146``
     - control
     - killed
     - injected_errors: 5 mismatches, first: table 0: inject_done pulses 0
   * - M23
     - ``dacl_tile.sv:152``
     - data
     - killed
     - checker dacl_tile_harness.u_tile.u_tile_checker.assert_inject_done_pulse
   * - M24
     - ``dacl_chunk_table.sv:57``
     - data
     - killed
     - tables_clear_after_init: 5741 mismatches, first: chunk 0 word 1: E read [[5, 2], [3, 1]] ...
   * - M25
     - ``dacl_prio_resolve.sv:226``
     - control
     - killed
     - random_lookups_against_linear_search: 1 mismatches, first: unexpected error reports ...
   * - M26
     - ``dacl_prio_resolve.sv:153``
     - data
     - killed
     - random_lookups_against_linear_search: 1228 mismatches, first: winner {'counter_gen': 0, ...
   * - M27
     - ``dacl_update_engine.sv:1114``
     - control
     - killed
     - tcam_modify_and_counters: TCAM re-insert DONE
   * - M28
     - ``dacl_update_engine.sv:504``
     - data
     - killed
     - lane_metadata_double_error: lane metadata injection not applied
   * - M29
     - ``dacl_update_lane.sv:642``
     - control
     - killed
     - signature_collision_compare: watchdog: no completion within 20000 cycles
   * - M30
     - ``dacl_update_lane.sv:632``
     - data
     - killed
     - lane_metadata_double_error: insert over a bad word: DONE
   * - M31
     - ``dacl_tcam.sv:524``
     - control
     - killed
     - random_match: header 0: winner with a rule ID of an entry invalid in the header's bank

After the port range encoder, the TCAM, the action formatter, the counters
and the resolver were restructured and the scrubber was added, the rows were
checked against the new sources. The lines of M11, M12, M14, M16 and M25 are
gone, and the text of M26 now stands only on a line of different meaning (an
error count of the resolver), so these six rows left the table. The lines of
M07, M15, M18, M20 and M22 moved to places where their text is no longer
unique, and their line numbers were set to the statement that moved, found
by its surrounding lines. Replacement rows were drawn for the same files and
kinds (M32 to M36 and M40), and the scrubber's share was drawn as M38 and
M39. M37 was drawn from ``dacl_slot_records.sv``, although the share table
gives the resolver's share to ``dacl_prio_resolve.sv``, so it was taken out
again after one run and the data row was drawn again as M40. In its one run
M37 survived, because its loop bound of 2 only adds writes to a bank index
that does not exist. The new and moved rows were run with
``python3 dv/mutants/run.py <ids> --jobs 3 --build-jobs 2 --timeout 2400``
and gave the results in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 10 46

   * - ID
     - Line at draw time
     - Kind
     - Verdict
     - First failure
   * - M07
     - ``dacl_epoch_ctrl.sv:109``
     - control
     - killed
     - commit_flip_timing: cycle 0
   * - M15
     - ``dacl_action_format.sv:371``
     - control
     - killed
     - latency_and_rate: assert 0 >= 290
   * - M18
     - ``dacl_regs.sv:238``
     - data
     - killed
     - test_staging_strobes: read 0x100 after strobed writes
   * - M20
     - ``dacl_cmd_queue.sv:335``
     - control
     - killed
     - checker dacl_host_harness.u_cmd_queue.u_checker.g_queue[0].a_head_valid_level
   * - M22
     - ``dacl_tile.sv:171``
     - control
     - killed
     - injected_errors: table 0: inject_done pulses 0
   * - M32
     - ``dacl_port_range.sv:656``
     - control
     - killed
     - checker dacl_port_range.u_port_range_checker.g_bank[0].g_field[0].assert_no_zero
   * - M33
     - ``dacl_tcam.sv:120``
     - data
     - killed
     - random_match: header 4: winner with a wrong rule ID
   * - M34
     - ``dacl_action_format.sv:74``
     - data
     - killed
     - latency_and_rate: initialization did not finish
   * - M35
     - ``dacl_counters.sv:397``
     - data
     - equivalent
     - Proved equivalent with eqy at NumTiles 1 and 3 (section 6)
   * - M36
     - ``dacl_prio_resolve.sv:159``
     - control
     - killed
     - lookup_parity_error_and_repair: trial 0: injected lookup record
   * - M38
     - ``dacl_scrubber.sv:248``
     - data
     - killed
     - walks_random_latency: request started after a cycle with enable low
   * - M39
     - ``dacl_scrubber.sv:131``
     - control
     - killed
     - walks_fastest: watchdog: 0 of 2 passes in 4236 cycles
   * - M40
     - ``dacl_prio_resolve.sv:603``
     - data
     - killed
     - random_lookups_against_linear_search: 1107 mismatches

The register block, the port range encoder and the tile were then split into
units, and the resolver and the engine were reworked. No row's line is gone.
The line of M32 moved with the boundary lists into ``dacl_port_bounds.sv``
(line 408), and its checker is now
``dacl_port_bounds.u_port_bounds_checker``. The line numbers of M01, M02,
M06, M10, M17, M18, M19, M21 to M24, M27 to M31 and M40 were set to the
lines where their statements now stand. For M18 and M22, whose text occurs
more than once, the statement was found by its surrounding lines.

The engine's command sequence and the lane's vector sequence were later
moved into units of their own, again without removing a row's line. M27
now stands in ``dacl_update_cmd.sv`` (line 456), M28 in
``dacl_update_engine.sv`` (line 309), and M29 and M30 in
``dacl_update_lane_vector.sv`` (lines 309 and 237). Their texts are
unchanged apart from the alignment of M30, which the runner ignores.

The four update engine rows were then set to name their killing case
instead of the whole engine testbench, and were run again with ``python3
dv/mutants/run.py M27 M28 M29 M30 --jobs 2 --row-jobs 1 --build-jobs 2
--timeout 2400`` on builds without coverage, at a load average of about 50.
Each was killed by the same case with the same first failure, as given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 50

   * - ID
     - Case
     - Wall time
     - First failure
   * - M27
     - ``commands-tcam_modify_and_counters``
     - 464 s
     - tcam_modify_and_counters: TCAM re-insert DONE
   * - M28
     - ``errors-lane_metadata_double_error``
     - 473 s
     - lane_metadata_double_error: lane metadata injection not applied
   * - M29
     - ``errors-signature_collision_compare``
     - 426 s
     - signature_collision_compare: watchdog: no completion within 20000 cycles
   * - M30
     - ``errors-lane_metadata_double_error``
     - 368 s
     - lane_metadata_double_error: insert over a bad word: DONE

The flop-table recovery, the error counts and the split of the resolver
then changed the port range encoder, the boundary lists, the TCAM, the
action formatter, the register block, the tile, the scrubber and the
resolver. The texts of M10 (``assign edit_go = insert_go || remove_go;``,
which now also takes the restore command) and M32 (the count enable of the
boundary list, now written per record for the resync) are gone, so these
two rows left the table, which now holds 30 rows. The statements of M36 and
M40 moved unchanged with the record encoding and the merges into
``dacl_prio_merge.sv`` (lines 198 and 526), and their test still builds the
resolver wrapper that holds that unit. The line numbers of M15, M18, M19,
M22, M23, M31, M33, M38 and M39 were set to the lines where their
statements now stand, each found by the four lines above and below it in
the earlier source. These rows were not run again before the change was
committed, and their next verdicts are those of ``make mutants`` in CI.

The written flags held twice, the vector take decided in the engine and the
poisoned chunk-table copies then added lines to the TCAM, the tile and the
engine, with no row's text gone. M31 and M33 now stand on lines 579 and 124
of ``dacl_tcam.sv``, M22 and M23 on lines 158 and 164 of ``dacl_tile.sv``
and M28 on line 292 of ``dacl_update_engine.sv``. M15, M24, M28, M31, M33
and M34 were run on the changed units and killed.

The layout size parameters of the command queue and the update lane then
moved M20 and M21 to lines 351 and 354 of ``dacl_cmd_queue.sv`` and M29
and M30 to lines 336 and 264 of ``dacl_update_lane_vector.sv``, with their
texts unchanged apart from the alignment of M30. All four were killed in
the last CI run of the test plan (section 7.6).

6 Equivalent Mutants
====================

M08 only changes the tie-break in ``main_shape()`` of ``dacl_ram_sp``. The
two cost functions were evaluated for the vector memory (266x16), for the
action RAM (39 bits wide, NumTiles times 256 plus TcamEntries words) at
NumTiles 1 to 12 with TcamEntries 16 and 64, and for the ``test_ram``
shapes. Only the action RAM at NumTiles 2 and above changes arrangement. It
keeps the same number and shape of macros, and only the column group that
holds them changes.

``python3 dv/mutants/prove_m08.py`` proves this with eqy. For each build it
copies ``rtl/dacl_ram_sp.sv`` as gold, applies the M08 row to a second copy
as gate, reads both with ``read_slang`` and the macro models from
``rtl/asap7/``, and flattens them with the memories kept whole. Because the macro instances sit
under different group names, the gold names below ``g_group[1]`` are paired
with the gate names below ``g_group[0]``. Every partition is then proved with
the ``sby`` strategy (smtbmc with bitwuzla, depth 3). The script works in
``eqy_m08/`` of the build folder and exits non-zero unless every build is
proved. The results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 15 20 50

   * - NumTiles
     - TcamEntries
     - Action RAM
     - Result
   * - 3
     - 16
     - 39x784
     - Proved equivalent
   * - 3
     - 64
     - 39x832
     - Proved equivalent
   * - 12
     - 16
     - 39x3088
     - Proved equivalent
   * - 12
     - 64
     - 39x3136
     - Proved equivalent

The proof covers only these four builds. The action RAM of the other
NumTiles values from 2 to 11 takes the same arrangement change but was not
proved. ``run.py`` has no mark for an equivalent mutant, so the row carries the
proof as the reason in its waiver column, and ``run.py`` reports it as a
waived survivor.

M35 changes the width of the constant one in the packet count adder of
``dacl_counters`` from ``PktCountW + 1`` to ``PktCountW - 1`` bits. The
constant is still one and is extended to the width of the sum, so the adder
is unchanged. ``python3 dv/mutants/prove_m35.py`` proves this with eqy in the
same way as M08, with the whole unit in one partition, for NumTiles 1 and 3
with TcamEntries 16, and both builds were proved. A run at NumTiles 12 with
TcamEntries 64 did not finish within 30 minutes and was stopped, so that
build is not proved. M08 and M35 are the two waived rows.

