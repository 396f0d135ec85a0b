.. ===========================================================================
.. mutants.rst : deliberate RTL faults and the tests that catch them
.. ===========================================================================

=============================
Driffield-ACL Mutant Testing
=============================

1 Mutants
=========

The unit tests are measured against 30 one-line faults planted in the RTL.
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

4 Running
=========

``make mutants`` runs ``dv/mutants/run.py`` over the whole table, and a list
of IDs can be given to run part of it. For each mutant the script copies the
tree without ``build/``, checks that the old text is still on its line,
applies the change to the copy and runs the named test there with its own
``DACL_BUILD``. Whitespace is ignored in the comparison, and a line that has
moved is still used when its old text occurs exactly once in the file. Each
run is one Verilator build per test case, with two compile jobs
(``--build-jobs``), and a wall-clock limit of 900 s (``--timeout``). With
``--jobs N`` the script runs N mutants at a time, each in its own copy and
build folder, and still prints the results in table order. The verdicts are
listed in the following table.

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

The script prints one line per mutant and ends with ``N passed, M failed``.
It exits non-zero when a mutant is not killed, unless the row carries a
waiver with its reason. The table allows at most two waivers. A row leaves
the table only when it does not build or its line is gone.

5 Results
=========

The results below were measured with ``python3 dv/mutants/run.py``, the
command behind ``make mutants``, in batches of IDs that together cover all 30
rows. The engine mutants (M27 to M30) ran with ``--timeout 3000``, because
on a loaded machine the engine build alone can take longer than the default
limit. M18, M23 and M24 were run again with ``--jobs 2 --build-jobs 1``
after their tests were extended, and M18 once more with the default options
after a last edit of its testbench. Their rows give these runs. The table
lists every mutant with its operator, the verdict and the check that caught
it. A line number in parentheses is the line on which the old text was found
at run time, because the engine and lane files changed between the draw and
the run.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 14 12 32

   * - ID
     - Line
     - Kind
     - Change
     - Verdict
     - Caught by
   * - M01
     - ``dacl_ingress.sv:78``
     - control
     - ``1'b1`` to ``1'b0``
     - killed
     - Checker ``assume_beat_held``
   * - M02
     - ``dacl_ingress.sv:144``
     - data
     - ``+ 1`` to ``- 1``
     - killed
     - Checker ``assert_seq_step``
   * - M03
     - ``dacl_key_extract.sv:195``
     - data
     - ``==`` to ``!=``
     - killed
     - Test ``directed_ext_beyond_valid``
   * - M04
     - ``dacl_key_extract.sv:205``
     - control
     - ``!`` removed
     - killed
     - Checker ``assert_tag_delay``
   * - M05
     - ``dacl_key_extract.sv:551``
     - control
     - ``&&`` to ``||``
     - killed
     - Test ``directed_icmp``
   * - M06
     - ``dacl_epoch_ctrl.sv:62``
     - data
     - ``+ 1`` to ``- 1``
     - killed
     - Checker ``a_no_overflow``
   * - M07
     - ``dacl_epoch_ctrl.sv:105``
     - control
     - ``!`` removed
     - killed
     - Test ``commit_flip_timing``
   * - M08
     - ``dacl_ram_sp.sv:95``
     - control
     - ``<`` to ``<=``
     - survived
     - None (proved equivalent, see 6)
   * - M09
     - ``dacl_secded_dec.sv:62``
     - data
     - ``<`` to ``<=``
     - killed
     - Test ``clean_words``
   * - M10
     - ``dacl_port_range.sv:223``
     - data
     - ``||`` to ``&&``
     - killed
     - Test ``edit_operations``
   * - M11
     - ``dacl_port_range.sv:41``
     - control
     - ``==`` to ``!=``
     - killed
     - Test ``edit_operations``
   * - M12
     - ``dacl_tcam.sv:360``
     - data
     - ``1'b1`` to ``1'b0``
     - killed
     - Test ``error_injection``
   * - M13
     - ``dacl_tcam.sv:299``
     - control
     - ``!`` removed
     - killed
     - Test ``engine_port``
   * - M14
     - ``dacl_action_format.sv:322``
     - data
     - ``&&`` to ``||``
     - killed
     - Test ``random_traffic``
   * - M15
     - ``dacl_action_format.sv:189``
     - control
     - ``!`` removed
     - killed
     - Test ``latency_and_rate``
   * - M16
     - ``dacl_counters.sv:411``
     - data
     - ``&&`` to ``||``
     - killed
     - Test ``back_to_back``
   * - M17
     - ``dacl_counters.sv:80``
     - control
     - ``==`` to ``!=``
     - killed
     - Test ``back_to_back``
   * - M18
     - ``dacl_regs.sv:205``
     - data
     - ``1'b0`` to ``1'b1``
     - killed
     - Test ``test_staging_strobes``
   * - M19
     - ``dacl_regs.sv:533``
     - control
     - ``==`` to ``!=``
     - killed
     - Test ``test_reset_values``
   * - M20
     - ``dacl_cmd_queue.sv:215``
     - control
     - ``!`` removed
     - killed
     - Checker ``a_head_valid_level``
   * - M21
     - ``dacl_cmd_queue.sv:218``
     - data
     - ``1'b0`` to ``1'b1``
     - killed
     - Checker ``a_head_valid_level``
   * - M22
     - ``dacl_tile.sv:146``
     - control
     - ``!`` removed
     - killed
     - Test ``injected_errors``
   * - M23
     - ``dacl_tile.sv:152``
     - data
     - ``1'b1`` to ``1'b0``
     - killed
     - Checker ``assert_inject_done_pulse``
   * - M24
     - ``dacl_chunk_table.sv:57``
     - data
     - ``+ 1`` to ``- 1``
     - killed
     - Test ``tables_clear_after_init``
   * - M25
     - ``dacl_prio_resolve.sv:226``
     - control
     - ``!=`` to ``==``
     - killed
     - Test ``random_lookups_against_linear_search``
   * - M26
     - ``dacl_prio_resolve.sv:153``
     - data
     - ``<`` to ``<=``
     - killed
     - Test ``random_lookups_against_linear_search``
   * - M27
     - ``dacl_update_engine.sv:1114`` (1125)
     - control
     - ``==`` to ``!=``
     - killed
     - Test ``tcam_modify_and_counters``
   * - M28
     - ``dacl_update_engine.sv:504`` (515)
     - data
     - ``==`` to ``!=``
     - survived
     - None
   * - M29
     - ``dacl_update_lane.sv:642`` (680)
     - control
     - ``!=`` to ``==``
     - survived
     - None
   * - M30
     - ``dacl_update_lane.sv:632`` (618)
     - data
     - ``1'b1`` to ``1'b0``
     - survived
     - None

Together the batches give 26 passed and 4 failed. Every mutant that was
not killed is listed with its cause in the following table. No row carries
a waiver.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - ID
     - Cause
   * - M08
     - With ``<=`` a later macro arrangement of equal cost replaces the
       earlier one. The action RAM then places its ``fakeram7_2048x39``
       macros in ``g_group[0]`` instead of ``g_group[1]``. The change was
       proved equivalent with eqy for four builds (section 6), but
       ``run.py`` still reports the row as survived.
   * - M28
     - The test passed with the change applied. A test that fails on it
       has not been written yet.
   * - M29
     - The test passed with the change applied. A test that fails on it
       has not been written yet.
   * - M30
     - The test passed with the change applied. A test that fails on it
       has not been written yet.

In the M18 run 12 of the 14 cases of ``test_host_regs`` failed and none
hung. ``test_push_beside_fetch`` now ends on its cycle watchdog. Every wait
in the host testbench that could hang (bus transfers, the reset release and
the helper tasks) is bounded at 2,000 cycles and fails with
``AssertionError`` when the bound is reached. In the M23 run the bound
checker stopped ``injection_takes_one_write``, which keeps one injection
armed over four writes and expects exactly one ``tile_regs_inject_done``
pulse and a flagged read of the first word only. In the M24 run
``tables_clear_after_init`` read stale IDs from the engine copy. That case
reads every engine-copy word of every chunk and looks up all 256 values of
every chunk in both banks, with no table writes after reset.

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
proved. ``run.py`` has no mark for an equivalent mutant, so it still reports
M08 as survived and exits non-zero on it while the row carries no waiver.

