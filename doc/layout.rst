.. ===========================================================================
.. layout.rst : unit layouts on ASAP7 at both corners
.. ===========================================================================

=======================
Driffield-ACL Layout
=======================

1 Flow
======

The block is laid out unit by unit, because the reduced build of 3 tiles
and 16 TCAM entries is about two million cells, far more than the flow
routes within the memory and time of the development machines. Every unit is taken by the stock OpenROAD flow on
the ASAP7 platform from RTL to a routed, extracted layout, with the unit as
the top level and its own ports as the timing boundary. One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every run. Only the unit and its parameter
overrides change, and they are given on the command line:

.. code-block:: sh

   make pnr-unit UNIT=dacl_action_format PARAMS="NumTiles=3 TcamEntries=16"
   make pnr

``make pnr`` runs the list ``PNR_RUNS`` of the Makefile one unit after the
other and prints the checked figures of every run. Parameterized units run
at the layout size of the specification (3 tiles, 16 TCAM entries).
``NAME`` gives a run its own folder, ``PNR_CORES`` sets the flow threads (2
by default), ``PNR_SOURCE`` names another source tree to lay out (an export
of a branch, for example), and every run starts again from synthesis.
The flow writes under ``build/pnr/``, and nothing from it is committed.

The flow settings are given in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Cells
     - ASAP7 RVT, NLDM Liberty, with the platform's excluded cells
   * - Synthesis
     - Yosys with ``read_slang``, flat, ``DACL_ASAP7_MACROS`` defined
   * - Macros
     - Every ``fakeram7`` and ``fakeregfile`` shape the RAM wrappers can
       select, from its LEF and Liberty files, with a 2 um halo
   * - Floorplan
     - Square core at 20 % utilization, 2 um margin, placement density 0.55
   * - Pins
     - M4 and M5, at least one track apart
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
   * - Parasitics
     - OpenRCX extraction of the routed layout, one RC corner for both
       timing corners

The utilization is low because the action formatter holds a
``fakeram7_2048x39`` macro, which is 166.6 um tall and must fit in the
core. Pins may sit on adjacent tracks because the header ports of the
ingress unit (2,481 pins) have more pins than a core sized by cell area
has positions for at two tracks.

2 Constraints
=============

The constraints are given in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,222 ps (450 MHz), propagated after clock tree synthesis
   * - Input delay, every input but ``clk``
     - 555.5 ps maximum, 111.1 ps minimum
   * - Output delay, every output
     - 555.5 ps maximum, 0 ps minimum
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 3.898 fF
   * - Timing exceptions
     - None

In a unit ``rst_n`` is the synchronized reset that ``dacl_reset_sync``
releases on a clock edge, so it is timed like any other input, and the
recovery and removal checks of the flops it clears are included. In
``dacl_reset_sync`` itself ``rst_n`` is the asynchronous chip reset, and
timing it is pessimistic but harmless.

3 Checks
========

After the flow, ``syn/pnr_corners.tcl`` runs inside the final report step
on the extracted layout and writes ``6_corners.rpt`` with the worst setup
and hold slack and the count of violating endpoints at each corner, and the
count of signal nets with more than one pin and no wire. ``syn/pnr_check.py``
then reads that report, the router's DRC report (``5_route_drc.rpt``), the
synthesis statistics and the metrics of the route and final steps. A run
passes when all of the following hold:

- every report and metric named above is present and every line of the two
  text reports is parsed;
- the DRC count of the report equals the router's own count and is zero;
- no signal net is unrouted;
- the worst setup and hold slack at WC and at BC are zero or more, with no
  violating endpoint.

``make pnr-unit`` fails when the flow or the check fails, and ``make pnr``
fails when any run fails.

4 Results
=========

Every unit in the following table was laid out by ``make pnr-unit`` with
the unit and parameters of its row and passed ``syn/pnr_check.py``, with
the exception described below the table. ``make pnr`` itself has not
been run through its whole list. Cells are counted after synthesis and
after routing (tap, tie, buffer and hold cells included, fill cells
excluded). Area is the placed cell and macro area, and utilization is that
area over the core area. Slack is the worst slack after extraction, in ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells, synthesized
     - Cells, routed
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC
     - Wire (um)
   * - ``dacl_reset_sync``
     - None
     - 5
     - 26
     - 0
     - 1.8
     - 45.4 %
     - 1,473.5
     - 1,576.9
     - 58.7
     - 33.8
     - 0
     - 13
   * - ``dacl_epoch_ctrl``
     - None
     - 184
     - 283
     - 0
     - 27.4
     - 23.2 %
     - 972.2
     - 1,044.2
     - 28.7
     - 43.0
     - 0
     - 408
   * - ``dacl_ingress``
     - None
     - 4,361
     - 8,587
     - 0
     - 1,052.2
     - 27.9 %
     - 572.7
     - 869.4
     - 23.5
     - 45.9
     - 0
     - 37,811
   * - ``dacl_action_format``
     - ``NumTiles=3``, ``TcamEntries=16``
     - 4,912
     - 8,763
     - 2
     - 7,578.0
     - 20.4 %
     - 600.2
     - 874.1
     - 14.9
     - 3.3
     - 0
     - 40,945
   * - ``dacl_counters``
     - ``NumTiles=3``, ``TcamEntries=16``
     - 10,278
     - 16,733
     - 21
     - 7,691.2
     - 21.1 %
     - 74.0
     - 777.7
     - 61.3
     - 3.5
     - 0
     - 197,503
   * - ``dacl_key_extract``
     - None
     - 12,382
     - 15,010
     - 0
     - 2,063.5
     - 22.3 %
     - 838.1
     - 971.8
     - 39.7
     - 40.4
     - 0
     - 81,491
   * - ``dacl_prio_merge``
     - ``NumTiles=3``
     - 3,877
     - 5,550
     - 0
     - 627.1
     - 24.0 %
     - 270.3
     - 770.6
     - 9.9
     - 37.0
     - 0
     - 20,302
   * - ``dacl_update_bound_scan``
     - ``NumTiles=3``
     - 608
     - 1,046
     - 0
     - 98.8
     - 27.2 %
     - 729.9
     - 939.1
     - 33.0
     - 47.0
     - 0
     - 3,165
   * - ``dacl_update_err_report``
     - None
     - 739
     - 999
     - 0
     - 95.6
     - 23.2 %
     - 226.5
     - 704.6
     - 192.4
     - 150.1
     - 0
     - 2,599
   * - ``dacl_update_lane_config``
     - None
     - 1,288
     - 2,546
     - 0
     - 196.6
     - 32.9 %
     - 520.4
     - 823.2
     - 199.9
     - 154.1
     - 0
     - 10,507
   * - ``dacl_scrubber``
     - ``NumTiles=3``, ``TcamEntries=16``, ``ScrubCountW=12``
     - 1,979
     - 2,715
     - 0
     - 295.9
     - 23.1 %
     - 1,045.1
     - 1,383.6
     - 22.4
     - 30.7
     - 0
     - 6,891

The detailed routing of the action formatter was stopped once by the
out-of-memory killer of the shared machine, at 4.1 GB, while other jobs
held most of the machine's memory. Its route, fill and report steps were
then run again by the flow from the saved global route with the same
configuration, and checked by ``syn/pnr_check.py``. The figures above come
from that run. The two macros of the unit are
``fakeram7_2048x39``. Its hold slack at BC (3.3 ps) is the smallest margin
of any unit.

The scrubber row is the version whose error count sum takes two
registered stages. Against the earlier layout of the single-cycle sum
(2,396 cells, 568.1 ps of setup slack at WC), it has fewer cells and
nearly twice the setup margin at WC. Its ``ScrubCountW`` is the value the
top level passes.

The 21 macros of the counter unit are ``fakeregfile_128x64``. Its two
smallest margins are both at a macro. The worst setup path at WC runs from
the ``pipe_en`` input through the address logic to the read address of a
macro (74.0 ps). It passes through 18 buffers from hold repair,
because the macro clock pins are reached late (310 ps at BC, against
149 ps at a launching flop). The worst hold path at BC (3.5 ps) ends at the
write data of a macro. Detailed routing took eight passes to clear the
3,966 violations of its first pass.

The merge has no other parameter, because its widths follow from the
package. Its hold slack at WC (9.9 ps) is the removal check of a tag flop
against ``rst_n``, and its worst setup path at WC runs from the record
read slot to the ``resolve_engine_record_rsp`` output.

The error report and the lane configuration of the engine hold no flop,
so their figures are those of the paths from their inputs to their
outputs, timed against a clock without a source because neither unit has
a ``clk`` port. In the error report the worst path at WC runs
through the 34 stages of the search for the last lane that reported an
error, inside the 1,111 ps that the two port delays leave.

The routed cell count of the ingress unit is about twice the synthesized
count. The flow buffers its ports (1,204 input and 1,269 output buffers),
and clock tree synthesis inserts 1,222 hold buffers for the 1,130
endpoints that missed hold before repair.

5 Reduced and Sub-Unit Runs
===========================

A unit of more than about 40,000 cells after synthesis is laid out at
reduced parameters or as its sub-units. These runs use the flow,
constraints and checks of sections 1 to 3 and were made by ``make
pnr-unit`` with the unit and parameters of their rows, which are also
entries of ``make pnr``. Every run in the following table passed
``syn/pnr_check.py``. The columns are those of section 4, and the last
column states how far the run stands for the unit at full size.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells, synthesized
     - Cells, routed
     - Macros
     - Area (um2)
     - Utilization
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC
     - Wire (um)
     - Representation
   * - ``dacl_tile_report``
     - None
     - 4,827
     - 6,088
     - 0
     - 633.1
     - 22.7 %
     - 140.7
     - 973.8
     - 36.3
     - 52.2
     - 0
     - 25,521
     - Whole. The sub-unit has no parameters, and every tile holds the
       same instance.
   * - ``dacl_port_range``
     - ``ListBoundaries=11``
     - 21,502
     - 25,132
     - 0
     - 2,912.1
     - 21.6 %
     - 294.5
     - 1,014.1
     - 25.6
     - 43.8
     - 0
     - 142,302
     - Every structure of the unit at 11 of the 127 boundaries per list.
       Selects and encoders over a list are shallower than at full size.
   * - ``dacl_chunk_table``
     - None
     - 2,596
     - 3,378
     - 2
     - 931.3
     - 20.9 %
     - 614.1
     - 1,066.8
     - 3.4
     - 4.5
     - 0
     - 15,098
     - Whole. The sub-unit has no parameters, and the tile holds 13
       instances of it, one per chunk.

The port range and its boundary lists (``dacl_port_bounds``) take the list
length from the parameter ``ListBoundaries``. Its default is the package
value of 127, which the top level uses, and the reduced value serves layout
only. The lists alone have 140,007 cells after synthesis at 127 boundaries,
and ``make synth-unit`` gives the port range 21,611 cells at 11 boundaries
and 27,903 at 15. The run was made at 11 boundaries, the size that the free
memory of the shared machine allowed when it started. The reduced unit keeps
both banks and both fields of each list, the count record, the SECDED check
bits of every record, the repair port and sweep and the lookup encoder. The
index and count fields stay 7 bits wide, so the ports are those of the full
unit. The sweep still walks all 512 record addresses, and those past the
count record of a list hold no record. A record select or an interval
encoder over 11 boundaries is 4 levels deep where 127 boundaries need 7,
and the looked-up port drives 11 comparators per list instead of 127, so
the setup slack of
the full unit is expected to be smaller than in this run. The full unit has
been timed only after synthesis (``doc/timing.rst``). The reduced
configuration is not simulated. The run was made before the doubled written
flags of the lists were merged, which add one flop per written flag (24 at
11 boundaries).

The two macros of the chunk table are ``fakeregfile_128x64``. Its hold
slack is 3.4 ps at WC and 4.5 ps at BC, close to the 3.3 ps of the action
formatter at BC (section 4). The chunk table was laid out on the sources
that carry poison through its copies.

The tile report run took 19 minutes of flow with a peak of 2.9 GB, the
chunk table run 7 minutes with 2.3 GB, and the port range run 62 minutes
with 9.0 GB. Detailed routing took 46 of the port range's minutes and
needed 7 passes to clear the 7,574 violations of its first.

The units in the following table were measured by ``make synth-unit`` for
a reduced or sub-unit run and have not been laid out. They were measured
before the chunk-table and written-flag changes were merged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells, synthesized
     - Status
   * - ``dacl_update_lane``
     - ``LaneTiles=1``
     - 49,877
     - Not run. The lane is 50,352 cells at ``LaneTiles=4``, because almost
       all of its logic is repeated per vector ID (``doc/timing.rst``,
       section 4.2), and no parameter brings it below 40,000 cells. The
       port range run above peaked at 9.0 GB for 21,502 cells, and less
       than 16 GB of the shared machine was free while a run of this size
       could have been started.
   * - ``dacl_tile_vectors``
     - None
     - 108,776
     - Not run. It has no parameters, and its only sub-modules are the
       SECDED and RAM wrappers, so a run needs the whole unit or a reduced
       configuration that the RTL does not offer.
   * - ``dacl_slot_records``
     - None (the values of ``dacl_prio_slice``)
     - 77,181
     - Not run, for lack of time. Whether a smaller ``WordSlots`` would
       stand for the unit has not been examined.
   * - ``dacl_tcam``
     - ``TcamEntries=4``
     - 28,897
     - Not run, for lack of time.
   * - ``dacl_tcam``
     - ``TcamEntries=2``
     - 17,825
     - Started, not finished. On the merged sources the flow synthesized
       17,946 cells. Detailed routing had finished its first pass with
       5,373 violations when the run was stopped for lack of time, so it
       has no result.

6 Units Not Laid Out
====================

The units in the following table have no layout result, so they have not
been shown to route or to meet 450 MHz at both corners after layout. Cell
counts are from ``make synth`` at full size (``doc/timing.rst``) unless
section 5 gives a reduced one.

.. list-table::
   :header-rows: 1

   * - Unit
     - Status
   * - ``dacl_regs``
     - Not run, for lack of time. It has 11,793 cells at 12 tiles and runs
       whole at 3 tiles.
   * - ``dacl_cmd_queue``
     - Not run, for lack of time. It has no parameters and 40,845 cells,
       about the limit for a whole run.
   * - ``dacl_tile_vectors``
     - Not run (section 5). With ``dacl_chunk_table`` and
       ``dacl_tile_report`` laid out, it is the last sub-unit of the tile.
   * - ``dacl_tcam``
     - A run at 2 entries was started and not finished (section 5).
   * - ``dacl_prio_slice``
     - Not run. It has no parameters and 117,103 cells, of which
       ``dacl_slot_records`` holds 77,181 (section 5), so it needs a reduced
       configuration that the RTL does not offer.
   * - ``dacl_update_lane``
     - Not run (section 5).
   * - Sub-units of ``dacl_update_engine``
     - ``dacl_update_err_report``, ``dacl_update_lane_config`` and
       ``dacl_update_bound_scan`` are laid out (section 4). Not run, for lack
       of time: ``dacl_update_decode``, ``dacl_update_bound_cmd``,
       ``dacl_update_tcam_cmd``, ``dacl_update_vector_cmd``,
       ``dacl_update_scrub``, ``dacl_update_rebuild``,
       ``dacl_update_tile_port``, ``dacl_update_cmd``,
       ``dacl_update_table_seq`` and ``dacl_update_profile``, and the glue
       of the engine itself.

Two layouts are of earlier sources. The action formatter was laid out
before its default-action written flag was held twice (one flop more), and
the port range at 11 boundaries before the written flags of its boundary
lists were held twice (24 flops more at that size). Neither has been laid
out again.

The full block (``dacl_top``) has not been laid out at any size.
