.. ===========================================================================
.. mutants.rst : deliberate RTL faults and the tests that catch them
.. ===========================================================================

=============================
Driffield-ACL Mutant Testing
=============================

1 Mutants
=========

The tests are measured against one-line faults planted in the RTL. Every row
of ``dv/mutants/mutants.tsv`` is a deliberate test bug. It is applied only
to a copy of the source tree under ``build/mutants/`` and never to the
product (section 4). The table holds each row as its file, its line number
(at draw time, or where a later move of the row put it), its kind (control
or data), the old and new text of the line, the pytest node ID of the test
or case that must kill it, and a waiver column. It holds 89 rows.

A line counts as control when its code contains ``if``, ``else``, ``case``,
a state, an enable, a valid, a ready, a request, a grant or a reset. Every
other line counts as data. Every design file of ``rtl/dacl.f`` other than
the packages and the checkers holds at least one control row and one data
row, except ``dacl_secded_enc.sv``, which holds only the cover table, built
at elaboration, and the XOR trees of the check bits, with no enable, select
or condition on a signal.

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
and type declarations and without a system function (``$``) or ``genvar``,
that matches one of the operators in the following table. The operators are
tried in order and the first one found in the line is applied at its first
occurrence. The left side of a nonblocking assignment is never changed, so
its ``<=`` is never taken for a comparison.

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

3 Shares and Hand Rows
======================

The rows up to M40 were drawn for the units of the first build and the
scrubber, each once its own unit tests passed: one control and one data
line per file, two control lines for ``dacl_key_extract.sv``, and a single
line for ``dacl_ram_sp.sv``, ``dacl_secded_dec.sv`` and
``dacl_chunk_table.sv``. A row whose line left the sources left the table,
and its number is not reused. M41 to M91 give every further design file one
control and one data line. Each row names the single case expected to kill
it at the lowest cost: a unit testbench case where a unit testbench holds
the file, otherwise a case of the engine testbench. ``dacl_top.sv`` names
top-level cases.

A drawn line was replaced by one chosen by hand where the draw fell on a
reset branch or outside the logic that most needs a check. A hand row takes
the same operator that ``draw.sh`` would apply to its line, so it differs
from a drawn row only in the choice of line. The hand rows up to M91 are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 42 20

   * - ID
     - Line at draw time
     - Logic
     - Drawn line replaced
   * - M43
     - ``dacl_port_bounds.sv:407``
     - Restore decision of the boundary lists
     - Line 218 (repair read valid)
   * - M49
     - ``dacl_ram_1r1w.sv:177``
     - Row read enable of the macro arrangement
     - Line 98 (generate branch of the flop model)
   * - M50
     - ``dacl_ram_1r1w.sv:108``
     - Masked write of the flop model
     - Line 56 (loop over the macro shapes)
   * - M56
     - ``dacl_update_lane.sv:409``
     - Purge decision of a walked entry
     - Line 539 (reset branch)
   * - M57
     - ``dacl_update_lane.sv:134``
     - ID 0 counted by the vector budget
     - Line 531 (target flag)
   * - M68
     - ``dacl_update_table_seq.sv:110``
     - Hold of a pass after a retry
     - Line 225 (reset branch)
   * - M69
     - ``dacl_update_table_seq.sv:173``
     - Retry or poisoned copy of an uncorrectable source
     - Line 87 (reset value)
   * - M76
     - ``dacl_update_decode.sv:171``
     - Gang decode of a profile assignment
     - Line 215 (record read)
   * - M84
     - ``dacl_prio_slice.sv:251``
     - Rebuild slot request
     - Line 391 (reset branch)
   * - M85
     - ``dacl_prio_slice.sv:416``
     - Hold of the winner's bad flag during a stall
     - Line 203 (bank flop)
   * - M90
     - ``dacl_prio_resolve.sv:98``
     - Gang lead of each slice
     - None (no candidate line)

``dacl_prio_resolve.sv`` had no control line by the rule of section 1, and
its data row M90 mutates a ``localparam`` line, which ``draw.sh`` skips.
M51 is equivalent (section 6), so a second data line of
``dacl_secded_enc.sv`` was drawn as M91.

Rows M92 to M99 were chosen by hand, on logic that a reviewer would check
first, to complete the rule of section 1. Each names the shortest case
expected to reach its line. They are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - ID
     - Line at draw time
     - Change
   * - M92
     - ``dacl_update_tile_port.sv:123``
     - Rebuild select of the chunk request inverted
   * - M93
     - ``dacl_update_tile_port.sv:125``
     - Vector request of the rebuild replaced by that of the sequencer
   * - M94
     - ``dacl_prio_resolve.sv:120``
     - Pipeline enable of the slices tied high
   * - M95
     - ``dacl_chunk_table.sv:83``
     - Initialization condition of the chunk table inverted
   * - M96
     - ``dacl_ram_sp.sv:170``
     - Write data of a column group taken from the first group
   * - M97
     - ``dacl_secded_dec.sv:76``
     - Single-error flag with an OR in place of an AND
   * - M98
     - ``dacl_update_cmd.sv:489``
     - High index of a range taken from the low index
   * - M99
     - ``dacl_update_engine.sv:336``
     - Vector phase done when any lane is done, in place of every lane

``dacl_update_tile_port.sv`` holds only instances and a port multiplexer,
and no line outside its generate loop holds an operator of the list, so
both its rows sit on the multiplexer. M96 is placed on the write data of a
column group, because no single-port shape of ``test_ram`` maps a group onto
more than one macro column, and a row on the column write of line 182
survived every case of ``test_ram``.

4 Running
=========

4.1 Schema Copy
---------------

``make mutants`` runs ``dv/mutants/run.py`` over the whole table, and a list
of IDs can be given to run part of it. The script makes one copy of the
tree without ``build/`` (``build/mutants/schema/``) and places every row of
the table in it behind a run-time selector, a mutant schema. Each mutated
module of the copy declares ``dacl_mutant_selected``, read at time zero from
the plusarg ``+dacl_mutant=N``, and row M\ *N* is active only while the
selector equals *N*. Without the plusarg the selector is zero and the copy
behaves as the product. The selector exists only in the copy. The table
keeps the text form of each row (file, line, old and new text), and the
schema form is derived from it as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Statement holding the row's line
     - Schema form
   * - ``assign`` (one or more lines)
     - The right-hand side becomes ``(selected == N) ? (new) : (old)``
   * - ``if`` or ``end else if`` ending in ``begin``
     - The condition becomes a ternary on the selector
   * - ``for`` header
     - The loop condition becomes a ternary on the selector
   * - Port connection of an instance
     - The connected expression becomes a ternary on the selector
   * - Procedural assignment (one or more lines)
     - ``if (selected == N) begin <new> end else begin <old> end``

A statement that spans several lines is taken whole. The lines above the
row's line are added while they end in an operator, an opening bracket, a
comma or an equals sign, and the lines below it up to the first that ends in
``;`` or ``begin``. The row's line is replaced inside that text. Rows in one
statement become one nested ternary (M43 with M44, M76 with M77). The old
text is compared with whitespace ignored, and a line that has moved is
still used when its old text occurs exactly once in the file. Any other row
stops the stage before a build.

Rows whose line is evaluated at elaboration cannot be derived, and their
schema lines are given by hand in ``dv/mutants/schemata.tsv``, keyed by row
ID. The row text in ``mutants.tsv`` is unchanged for each of them. The hand
rows are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - ID
     - Schema
   * - M51, M91
     - ``build_cover()`` of ``dacl_secded_enc`` takes the row number as an
       argument. The cover table is built three times (product, M51, M91)
       and the parity loop selects one by the selector.
   * - M90
     - ``GangLead`` of each resolver slice is computed for the product and
       for the mutant and becomes a signal chosen by the selector. The
       ``g_lead`` branch is generated for a slice that leads in either form
       and passes the gang vectors only while the slice leads.
   * - M08
     - None. The tie-break of ``main_shape()`` changes the macro arrangement
       of ``dacl_ram_sp``, so the row keeps a copy of its own
       (``build/mutants/M08/``) with the text change applied.

4.2 Runs
--------

The script collects the cases of every row's test (a row names a whole test
or one of its cases) with their build group from ``dv/conftest.py``. Every
case used by a row is first run once in the copy without a selector, the
control run, which also makes the build of its group. A control run that
fails stops every row of its case and fails the stage, because either the
schema broke the design or the case is unstable. Only one control run of a
build group starts until that build is made, so that no run waits on the
build lock. A row's case starts once its control run has passed, with
``+dacl_mutant=N`` added to the simulator arguments. The cases of a row run
one after another in collection order and the row stops at its first
failing case. Cases of different rows run side by side, at most ``--jobs``
at a time, long cases first in the order of ``LONG_FIRST``. Every build
draws its compile jobs from one make jobserver of ``--build-jobs`` slots,
and the builds are made without coverage at the ``-O1`` of ``dv/sim.py``.
Every run writes its log and results files into its own folder
(``build/mutants/schema/runs/``), so that runs of one case do not share a
results file. The wall-clock limit (``--timeout``, 2,400 s for ``make
mutants``) applies to each run. The verdicts are listed in the following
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
     - Every case of the row passed
     - failed
   * - build error
     - Verilator or the C++ build failed
     - failed
   * - timeout
     - The wall-clock limit expired
     - failed
   * - no control
     - The control run of the row's case failed
     - failed
   * - error
     - The test failed in any other way
     - failed

The script prints a line for each control run and each row as it
finishes, then one line per mutant in table order, and ends with ``N
passed, M failed, K skipped, C of D control runs passed``. Passed counts the
killed mutants, skipped the survivors whose row carries a waiver or is a
known survivor (``KNOWN_SURVIVORS`` in ``dv/mutants/run.py``), and failed
every other mutant. A known survivor that is killed counts as passed. The
script exits non-zero when any mutant is failed or any control run failed.
The table allows at most two waivers (``MAX_WAIVERS``). With ``--show`` the
script only writes the schema copy, for reading.

5 Results
=========

``make mutants`` runs every row in CI (``doc/testplan.rst``, section 7.3).
In the run of ``bash .ci/run`` confined to two CPUs on commit ``104a4fc``
the stage passed with 86 rows killed and 3 counted as skipped, the two
waived rows and the known survivor, with 51 of 51 control runs passed. The outcome of each row
is given in the following table with the test or case that its row names.
A row that names a whole test is killed by its first failing case.

===  ==============================  =======  =====================================================================  ==============
ID   File                            Kind     Killing test or case                                                   Outcome
===  ==============================  =======  =====================================================================  ==============
M01  ``dacl_ingress.sv``             control  ``test_ingress.py::test_ingress``                                      killed
M02  ``dacl_ingress.sv``             data     ``test_ingress.py::test_ingress``                                      killed
M03  ``dacl_key_extract.sv``         data     ``test_key_extract.py::test_key_extract``                              killed
M04  ``dacl_key_extract.sv``         control  ``test_key_extract.py::test_key_extract``                              killed
M05  ``dacl_key_extract.sv``         control  ``test_key_extract.py::test_key_extract``                              killed
M06  ``dacl_epoch_ctrl.sv``          data     ``test_common.py::test_epoch_ctrl``                                    killed
M07  ``dacl_epoch_ctrl.sv``          control  ``test_common.py::test_epoch_ctrl``                                    killed
M08  ``dacl_ram_sp.sv``              control  ``test_common.py::test_ram``                                           waived
M09  ``dacl_secded_dec.sv``          data     ``test_common.py::test_secded``                                        killed
M15  ``dacl_action_format.sv``       control  ``test_edge.py::test_action_format``                                   killed
M17  ``dacl_counters.sv``            control  ``test_edge.py::test_counters``                                        killed
M18  ``dacl_regs.sv``                data     ``test_host.py::test_host_regs_sim``                                   killed
M19  ``dacl_regs.sv``                control  ``test_host.py::test_host_regs_sim``                                   killed
M20  ``dacl_cmd_queue.sv``           control  ``test_host.py::test_host_regs_sim``                                   killed
M21  ``dacl_cmd_queue.sv``           data     ``test_host.py::test_host_regs_sim``                                   killed
M22  ``dacl_tile.sv``                control  ``test_tile.py::test_tile``                                            killed
M23  ``dacl_tile.sv``                data     ``test_tile.py::test_tile``                                            killed
M24  ``dacl_chunk_table.sv``         data     ``test_tile.py::test_tile``                                            killed
M27  ``dacl_update_cmd.sv``          control  ``test_engine.py::test_engine[commands-tcam_modify_and_counters]``     killed
M28  ``dacl_update_engine.sv``       data     ``test_engine.py::test_engine[errors-lane_metadata_double_error]``     killed
M29  ``dacl_update_lane_vector.sv``  control  ``test_engine.py::test_engine[errors-signature_collision_compare]``    killed
M30  ``dacl_update_lane_vector.sv``  data     ``test_engine.py::test_engine[errors-lane_metadata_double_error]``     killed
M31  ``dacl_tcam.sv``                control  ``test_edge.py::test_tcam``                                            killed
M33  ``dacl_tcam.sv``                data     ``test_edge.py::test_tcam``                                            killed
M34  ``dacl_action_format.sv``       data     ``test_edge.py::test_action_format``                                   killed
M35  ``dacl_counters.sv``            data     ``test_edge.py::test_counters``                                        waived
M36  ``dacl_prio_merge.sv``          control  ``test_tile.py::test_prio_resolve``                                    killed
M38  ``dacl_scrubber.sv``            data     ``test_scrub.py::test_scrubber``                                       killed
M39  ``dacl_scrubber.sv``            control  ``test_scrub.py::test_scrubber``                                       killed
M40  ``dacl_prio_merge.sv``          data     ``test_tile.py::test_prio_resolve``                                    killed
M41  ``dacl_port_range.sv``          data     ``test_edge.py::test_port_range``                                      killed
M42  ``dacl_port_range.sv``          control  ``test_edge.py::test_port_range``                                      killed
M43  ``dacl_port_bounds.sv``         control  ``test_edge.py::test_port_range``                                      killed
M44  ``dacl_port_bounds.sv``         data     ``test_edge.py::test_port_range``                                      killed
M45  ``dacl_regs_errors.sv``         control  ``test_host.py::test_host_regs_sim``                                   killed
M46  ``dacl_regs_errors.sv``         data     ``test_host.py::test_host_regs_sim``                                   killed
M47  ``dacl_reset_sync.sv``          control  ``test_host.py::test_host_regs_sim``                                   killed
M48  ``dacl_reset_sync.sv``          data     ``test_host.py::test_host_regs_sim``                                   killed
M49  ``dacl_ram_1r1w.sv``            control  ``test_common.py::test_ram[1r1w_88x200_asap7]``                        killed
M50  ``dacl_ram_1r1w.sv``            data     ``test_common.py::test_ram[1r1w_12x16]``                               killed
M51  ``dacl_secded_enc.sv``          data     ``test_common.py::test_secded[6]``                                     known survivor
M52  ``dacl_update_profile.sv``      data     ``test_update_profile.py::test_update_profile``                        killed
M53  ``dacl_update_profile.sv``      control  ``test_update_profile.py::test_update_profile``                        killed
M54  ``dacl_top.sv``                 data     ``test_top.py::test_top[InitEndTest]``                                 killed
M55  ``dacl_top.sv``                 control  ``test_top.py::test_top[FiveRuleTest]``                                killed
M56  ``dacl_update_lane.sv``         control  ``test_engine.py::test_engine[commands-ipv4_inserts_and_purge]``       killed
M57  ``dacl_update_lane.sv``         data     ``test_engine.py::test_engine[commands-ipv4_inserts_and_purge]``       killed
M58  ``dacl_update_lane_meta.sv``    control  ``test_lane_meta.py::test_lane_meta[step_time]``                       killed
M59  ``dacl_update_lane_meta.sv``    data     ``test_lane_meta.py::test_lane_meta[step_counts]``                     killed
M60  ``dacl_update_lane_config.sv``  data     ``test_engine.py::test_engine[commands-ipv4_inserts_and_purge]``       killed
M61  ``dacl_update_lane_config.sv``  control  ``test_engine.py::test_engine[metadata_bytes]``                        killed
M62  ``dacl_update_bound_cmd.sv``    control  ``test_engine.py::test_engine[commands-boundary_split_across_tiles]``  killed
M63  ``dacl_update_bound_cmd.sv``    data     ``test_engine.py::test_engine[commands-boundary_split_across_tiles]``  killed
M64  ``dacl_update_bound_scan.sv``   data     ``test_engine.py::test_engine[commands-boundary_split_across_tiles]``  killed
M65  ``dacl_update_bound_scan.sv``   control  ``test_engine.py::test_engine[commands-boundary_split_across_tiles]``  killed
M66  ``dacl_update_vector_cmd.sv``   control  ``test_engine.py::test_engine[idle_slots]``                            killed
M67  ``dacl_update_vector_cmd.sv``   data     ``test_engine.py::test_engine[insert_counter_write]``                  killed
M68  ``dacl_update_table_seq.sv``    control  ``test_engine.py::test_engine[resync_hold]``                           killed
M69  ``dacl_update_table_seq.sv``    data     ``test_engine.py::test_engine[resync_hold]``                           killed
M70  ``dacl_update_tcam_cmd.sv``     control  ``test_engine.py::test_engine[commands-tcam_modify_and_counters]``     killed
M71  ``dacl_update_tcam_cmd.sv``     data     ``test_edge.py::test_tcam_cmd``                                        killed
M72  ``dacl_update_scrub.sv``        control  ``test_engine.py::test_engine[walk_profile_steps]``                    killed
M73  ``dacl_update_scrub.sv``        data     ``test_engine.py::test_engine[walk_single_bit]``                       killed
M74  ``dacl_update_err_report.sv``   data     ``test_engine.py::test_engine[walk_single_bit]``                       killed
M75  ``dacl_update_err_report.sv``   control  ``test_engine.py::test_engine[walk_single_bit]``                       killed
M76  ``dacl_update_decode.sv``       control  ``test_update_decode.py::test_update_decode[3]``                       killed
M77  ``dacl_update_decode.sv``       data     ``test_update_decode.py::test_update_decode[3]``                       killed
M78  ``dacl_update_profile_cmd.sv``  data     ``test_engine.py::test_engine[single_tile_profiles]``                  killed
M79  ``dacl_update_profile_cmd.sv``  control  ``test_engine.py::test_engine[commands-ipv6_gang_insert]``             killed
M80  ``dacl_update_rebuild.sv``      data     ``test_engine.py::test_engine[lane_metadata_rebuild]``                 killed
M81  ``dacl_update_rebuild.sv``      control  ``test_engine.py::test_engine[lane_metadata_rebuild]``                 killed
M82  ``dacl_slot_records.sv``        data     ``test_tile.py::test_prio_resolve``                                    killed
M83  ``dacl_slot_records.sv``        control  ``test_tile.py::test_prio_resolve``                                    killed
M84  ``dacl_prio_slice.sv``          control  ``test_tile.py::test_prio_resolve``                                    killed
M85  ``dacl_prio_slice.sv``          data     ``test_tile.py::test_prio_resolve``                                    killed
M86  ``dacl_tile_vectors.sv``        data     ``test_tile.py::test_tile[1]``                                         killed
M87  ``dacl_tile_vectors.sv``        control  ``test_tile.py::test_tile[1]``                                         killed
M88  ``dacl_tile_report.sv``         data     ``test_tile.py::test_tile[1]``                                         killed
M89  ``dacl_tile_report.sv``         control  ``test_tile.py::test_tile[1]``                                         killed
M90  ``dacl_prio_resolve.sv``        data     ``test_tile.py::test_prio_resolve``                                    killed
M91  ``dacl_secded_enc.sv``          data     ``test_common.py::test_secded[6]``                                     killed
M92  ``dacl_update_tile_port.sv``    control  ``test_engine.py::test_engine[lane_metadata_rebuild]``                 killed
M93  ``dacl_update_tile_port.sv``    data     ``test_engine.py::test_engine[lane_metadata_rebuild]``                 killed
M94  ``dacl_prio_resolve.sv``        control  ``test_tile.py::test_prio_resolve``                                    killed
M95  ``dacl_chunk_table.sv``         control  ``test_tile.py::test_tile[1]``                                         killed
M96  ``dacl_ram_sp.sv``              data     ``test_common.py::test_ram[sp_266x64_asap7]``                          killed
M97  ``dacl_secded_dec.sv``          control  ``test_common.py::test_secded[6]``                                     killed
M98  ``dacl_update_cmd.sv``          data     ``test_engine.py::test_engine[commands-ipv4_inserts_and_purge]``       killed
M99  ``dacl_update_engine.sv``       control  ``test_engine.py::test_engine[vector_phase-landing_plan_worst_case]``  killed
===  ==============================  =======  =====================================================================  ==============

5.1 Survivors
-------------

The three rows that are not killed are given in the following table with
their reasons. M08 and M35 carry waivers. M51 is a known survivor
(``KNOWN_SURVIVORS`` in ``dv/mutants/run.py``), counted as skipped, never as
passed, and listed in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 8 30 14 48

   * - ID
     - Change
     - Outcome
     - Reason
   * - M08
     - Tie-break of ``main_shape()`` in ``dacl_ram_sp``
     - Waived
     - Equivalent, proved by ``prove_m08.py`` at NumTiles 3 and 12 with
       TcamEntries 16 and 64 (section 6)
   * - M35
     - Width of the constant one in the packet count adder of
       ``dacl_counters``
     - Waived
     - Equivalent, proved by ``prove_m35.py`` at NumTiles 1 and 3 with
       TcamEntries 16 (section 6)
   * - M51
     - Encoder loop bound of the cover table
     - Known survivor
     - Equivalent, proved by ``prove_m51.py`` at the data widths 6, 17,
       39, 64 and 266 (section 6), with no waiver left for it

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
``rtl/asap7/``, and flattens them with the memories kept whole. Because the
macro instances sit under different group names, the gold names below
``g_group[1]`` are paired with the gate names below ``g_group[0]``. Every
partition is then proved with the ``sby`` strategy (smtbmc with bitwuzla,
depth 3). The script works in ``eqy_m08/`` of the build folder and exits
non-zero unless every build is proved. The results are given in the
following table.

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
proved. ``run.py`` has no mark for an equivalent mutant, so the row carries
the proof as the reason in its waiver column, and ``run.py`` reports it as a
waived survivor.

M35 changes the width of the constant one in the packet count adder of
``dacl_counters`` from ``PktCountW + 1`` to ``PktCountW - 1`` bits. The
constant is still one and is extended to the width of the sum, so the adder
is unchanged. ``python3 dv/mutants/prove_m35.py`` proves this with eqy in the
same way as M08, with the whole unit in one partition, for NumTiles 1 and 3
with TcamEntries 16, and both builds were proved. A run at NumTiles 12 with
TcamEntries 64 did not finish within 30 minutes and was stopped, so that
build is not proved.

M51 widens the loop that fills the parity cover table of
``dacl_secded_enc`` to ``i <= ParityW``. The extra pass writes a row past
the top of the table, which the language drops, so the encoder is
unchanged. ``python3 dv/mutants/prove_m51.py`` proves the equivalence
with eqy in the same way as M35, for the data widths 6, 17, 39, 64 and 266,
and every width was proved. slang stops on the out-of-range write in the
constant function, so the script reads both sides with ``-Wno-index-oob``.
To show that the proof can fail, it was run once more with the change of
M91 in place of M51, and no width was proved. M51 runs as a known survivor
(section 5.1).
