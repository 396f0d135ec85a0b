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
other and prints the checked figures of every run. Settings that differ
between units, the core utilization and the clock that launches the
inputs, are held in tables inside ``syn/config.mk`` and selected by the unit name,
never given on the command line. Parameterized units run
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
     - Square core at 20 % utilization, 2 um margin, placement density 0.55.
       A lower utilization for the units of the table below
   * - Pins
     - Signal pins on M4 and M5, at least one track apart. The clock pin on
       M7 at the middle of the top edge, placed first
       (``syn/pnr_clock_pin.tcl``)
   * - Hold repair
     - To 20 ps of hold slack (``HOLD_SLACK_MARGIN``)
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

Two units have more pins than the edge of a 20 % core holds even at one
track. Their core is enlarged by a lower utilization, as given in the
following table. The positions on the edge grow as the inverse square root
of the utilization. The pins stay on M4 and M5, because signal pins on M6
and M7 left spacing violations against the clock pin and shorts at the core
edge in earlier attempts (sections 4 and 6).

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Positions at 20 %
     - Utilization
     - Positions at that utilization
   * - ``dacl_update_vector_cmd``
     - 2,414
     - 1,632
     - 6 %
     - 2,800
   * - ``dacl_update_rebuild``
     - 7,686
     - 7,256
     - 10 %
     - 10,176

The settings changed while the runs of sections 4 to 6 were made, and each
run names the set it was made with, as given in the following table. The
clock pin and the hold margin were added because four units failed with a
spacing violation between the clock route and a signal pin on the next
track, and the lane at 16 IDs missed hold by 1.7 ps at WC. For a unit that
is in none of the tables of ``syn/config.mk``, sets B, C and D give the same
constraints and floorplan. Runs made under A have not been made again, so
``make pnr`` has not yet shown them under the current settings.

.. list-table::
   :header-rows: 1

   * - Set
     - Settings
   * - A
     - Clock pin placed by the pin placer among the signal pins, no hold
       margin, inputs timed from the ideal clock edge
   * - B
     - As A, with the clock pin on M7 (``syn/pnr_clock_pin.tcl``) and the
       20 ps hold margin
   * - C
     - As B, with the port latency and utilization tables of
       ``syn/config.mk`` (section 2) and the latency check of section 3
   * - D
     - As C, with the reference sink table of ``syn/config.mk`` (section 2)
       and its check (section 3). These are the current settings

2 Constraints
=============

The constraints are given in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,222 ps (450 MHz), propagated after clock tree synthesis
   * - Clock ``core_clock_ports``
     - Virtual, 2,222 ps, with the minimum and maximum latency of the unit
       from ``syn/config.mk`` (0 ps for a unit not in its table). Not
       created for a unit with a reference sink
   * - Input delay, every input but ``clk``
     - 555.5 ps maximum, 111.1 ps minimum, from ``core_clock_ports``
   * - Input delay, unit with a reference sink
     - 555.5 ps maximum, 111.1 ps less the allowance of the unit minimum,
       from ``core_clock`` as propagated to the reference sink
   * - Output delay, every output
     - 555.5 ps maximum, 0 ps minimum, from the ideal edge of ``core_clock``
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 3.898 fF
   * - Timing exceptions
     - None

In the block the inputs of a unit are driven by flops of other units, whose
clock arrives through the same tree as that of the capturing flops. Counted
from the ideal clock edge, the minimum input delay ignores that latency, and
hold repair at the inputs of the command queue and the command unit reached
its buffer limit (sections 4 and 6). The inputs are therefore launched late
by the insertion latency of the unit, in one of two ways chosen per unit in
``syn/config.mk``.

A unit with a reference sink has its input delays counted from the clock
pin of one of its own flops or macros, as the propagated clock reaches it
(``set_input_delay -reference_pin``). Each corner then has its own latency,
and hold and setup at the inputs use the same sink. The sink is the
earliest one at BC after clock tree synthesis, and the minimum input delay
is cut by an allowance of 20 ps. The allowance covers the lead of the
earliest sink at WC, where another sink may be first, and the change of the
tree between the measured run and the run being checked. Before clock tree
synthesis the sink sees the ideal edge, so placement is timed as for a unit
without an entry.

A unit with a port latency entry has its inputs launched by the virtual
clock ``core_clock_ports``, delayed by the insertion latency of the unit.
Hold checks use its minimum latency, which is the earliest clock sink of the
unit at BC. Setup checks use its maximum latency, which is the latest sink
at WC, so setup at the inputs is harder than from the ideal edge by that
amount. The outputs stay on the ideal edge, because the delayed clock would
add its latency to their setup budget.

``make pnr-latency`` measures the latencies. It runs the flow of the unit
to clock tree synthesis without timing repair and then reads
``report_clock_latency`` at both corners, with wire parasitics estimated
from the placement (``syn/pnr_latency_cts.tcl``). It also prints the
earliest and latest sink by name. The entries of the port latency table were
taken before that script estimated parasitics, and without wire parasitics
the tree reads well under half of its latency. The earliest sink of the
command queue read 83.3 ps at BC and 153.6 ps at WC without them, and
231.7 ps and 339.2 ps with them, on the same tree. The entry of the command
unit is therefore low. Its minimum is still below the earliest routed sink,
so hold at its inputs is pessimistic, but its maximum is below the latest
routed sink by 58 ps (section 4). A unit in neither table is timed from the
ideal edge, as before the tables existed, and its hold at the inputs is then
pessimistic by its own latency. Its setup at the inputs is optimistic by
the same amount against a block in which the driving flop sees that
latency.

The reference sinks are given in the following table, with the arrival of
the rising clock edge after clock tree synthesis in ps. The figures of the
tile port and the tile were read by ``syn/pnr_latency_cts.tcl`` from the
tree of their ``make pnr-latency`` runs. Those of the command queue were read, with the
same placement parasitics, from the tree of an earlier run of the unit on
the same unit sources, made under set A and stopped after clock tree
synthesis, so its tree in a run under set D may differ. A ``$`` in a flop
name is written ``?`` in ``syn/config.mk``, because the name passes through
make and the shell.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Reference sink
     - Sink at BC
     - Sink at WC
     - Earliest sink at WC
     - Allowance
   * - ``dacl_cmd_queue``
     - ``CmdQueueWords=16``
     - ``g_queue[0].u_ram.g_macros.hold_q[488]$_DFF_P_/CLK``
     - 231.7
     - 345.0
     - 339.2
     - 20
   * - ``dacl_update_tile_port``
     - ``NumTiles=3``
     - ``u_rebuild.rebuild_lane_count[270]$_DFFE_PN0P_/CLK``
     - 149.1
     - 231.4
     - 231.4
     - 20
   * - ``dacl_tile``
     - ``VectorChunks=2``
     - ``rclk`` of the lookup-copy macro of chunk 0 (``g_chunk[0].u_chunk_table.u_lookup_copy.g_macros.g_group[1].g_used.g_row[0].g_col[0].g_128x64.u_macro``)
     - 217.9
     - 313.2
     - 313.2
     - 20

The port latency entries are given in the following table, with the
measured figures in ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Earliest sink, BC
     - Latest sink, WC
     - Minimum
     - Maximum
   * - ``dacl_update_cmd``
     - ``NumTiles=3``, ``TcamEntries=16``
     - 66.9
     - 148.1
     - 65
     - 150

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
  violating endpoint;
- the minimum latency of ``core_clock_ports`` is no later than the earliest
  clock sink of the routed unit at either corner, so the hold relief at the
  inputs does not exceed what the tree of the unit gives;
- for a unit with a reference sink, the arrival at that sink less the
  allowance is no later than the earliest clock sink of the routed unit at
  each corner, and the arrival is reported at both corners.

The corner report also lists the earliest and latest clock sink at each
corner, the latency of ``core_clock_ports`` and the arrival at the
reference sink, and the check prints them.

``make pnr-unit`` fails when the flow or the check fails, and ``make pnr``
fails when any run fails.

4 Results
=========

Every unit in the following table was laid out whole by ``make pnr-unit``
with the unit and parameters of its row and passed ``syn/pnr_check.py``.
``make pnr`` itself has been run only with a list of its first two entries
(``dacl_reset_sync`` and ``dacl_epoch_ctrl``), which gave the figures of
their rows again. Cells are counted after synthesis and after routing (tap,
tie, buffer and hold cells included, fill cells excluded). Area is the
placed cell and macro area, and utilization is that area over the core
area. Slack is the worst slack after extraction, in ps. The settings
column names the set of section 1 that the run was made with.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Settings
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
     - A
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
     - A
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
     - A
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
     - A
     - 5,147
     - 9,041
     - 2
     - 7,601.6
     - 20.4 %
     - 553.4
     - 863.8
     - 22.5
     - 1.8
     - 0
     - 42,099
   * - ``dacl_counters``
     - ``NumTiles=3``, ``TcamEntries=16``
     - A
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
     - A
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
     - A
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
   * - ``dacl_regs``
     - ``NumTiles=3``, ``TcamEntries=16``, ``ErrSources=10``,
       ``ScrubCountW=12``
     - B
     - 10,312
     - 15,797
     - 0
     - 1,751.5
     - 25.2 %
     - 881.5
     - 1,005.8
     - 31.6
     - 30.1
     - 0
     - 70,120
   * - ``dacl_scrubber``
     - ``NumTiles=3``, ``TcamEntries=16``, ``ScrubCountW=12``
     - A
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
   * - ``dacl_update_decode``
     - ``NumTiles=3``, ``TcamEntries=16``
     - D
     - 328
     - 566
     - 0
     - 45.6
     - 28.8 %
     - 622.0
     - 886.4
     - 199.5
     - 153.0
     - 0
     - 1,374
   * - ``dacl_update_scrub``
     - ``NumTiles=3``
     - A
     - 512
     - 1,019
     - 0
     - 95.6
     - 29.6 %
     - 701.2
     - 924.5
     - 68.9
     - 37.6
     - 0
     - 3,883
   * - ``dacl_update_bound_scan``
     - ``NumTiles=3``
     - A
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
   * - ``dacl_update_bound_cmd``
     - ``NumTiles=3``
     - B
     - 1,323
     - 2,046
     - 0
     - 194.9
     - 25.0 %
     - 639.6
     - 892.2
     - 24.4
     - 36.0
     - 0
     - 5,797
   * - ``dacl_update_err_report``
     - None
     - A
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
   * - ``dacl_update_profile``
     - ``NumTiles=3``
     - A
     - 1,083
     - 1,291
     - 0
     - 127.2
     - 21.3 %
     - 844.6
     - 995.9
     - 55.7
     - 37.3
     - 0
     - 3,443
   * - ``dacl_update_lane_config``
     - None
     - A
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
   * - ``dacl_update_table_seq``
     - ``NumTiles=3``
     - B
     - 9,239
     - 19,270
     - 0
     - 1,967.1
     - 30.9 %
     - 370.9
     - 738.9
     - 31.0
     - 32.5
     - 0
     - 150,194
   * - ``dacl_update_tcam_cmd``
     - None
     - A
     - 2,197
     - 5,203
     - 0
     - 550.3
     - 30.9 %
     - 761.9
     - 949.4
     - 11.0
     - 36.6
     - 0
     - 15,380
   * - ``dacl_update_profile_cmd``
     - ``NumTiles=3``
     - D
     - 295
     - 460
     - 0
     - 39.4
     - 24.1 %
     - 794.2
     - 968.2
     - 32.7
     - 38.1
     - 0
     - 938
   * - ``dacl_update_vector_cmd``
     - ``NumTiles=3``
     - C
     - 492
     - 1,171
     - 0
     - 93.3
     - 9.8 %
     - 811.3
     - 979.0
     - 54.1
     - 36.8
     - 0
     - 5,742
   * - ``dacl_update_cmd``
     - ``NumTiles=3``, ``TcamEntries=16``
     - C
     - 9,860
     - 16,524
     - 0
     - 1,794.7
     - 26.6 %
     - 355.5
     - 680.1
     - 33.3
     - 35.7
     - 0
     - 74,590


The decoder and the profile command unit were laid out again on the
current sources, in which the tile number is split into gang and position by
a case table of the update package. Against their earlier layouts (343 and
294 cells, setup slack 584.4 ps and 753.8 ps at WC) the decoder has 15
fewer cells and 37.6 ps more setup slack at WC, and the profile command
unit one more cell and 40.4 ps more. Both runs were made with ``make
pnr-unit`` under set D, which for these units gives the constraints and
floorplan of sets B and C.

The runs of ``dacl_regs``, ``dacl_update_bound_cmd``,
``dacl_update_profile_cmd`` and ``dacl_update_table_seq`` were made with
the clock pin placement and the hold margin of section 1. Their first runs,
without them, ended with one or two spacing violations between the clock
route and the signal pin on the next track (``rst_n`` in the register
block), which the router did not clear. Those of the profile and boundary
command units ran all 64 router iterations, and those of the register block
and the table sequencer were stopped after more than ten iterations without
change. The hold slack of the boundary command unit at WC was 1.9 ps in its
first run. Every other run of the table was made before those two settings
were added.

The action formatter was laid out again on the current sources, with its
default-action written flag held twice. Against the earlier layout (4,912
cells, setup slack 600.2 ps at WC, hold slack 3.3 ps at BC) it has 235 more
cells and 46.8 ps less setup slack at WC. Its hold slack at BC (1.8 ps) is
the smallest margin of any laid-out unit. That path runs from
``init_addr_q[3]`` through two cells to the address of a
``fakeram7_2048x39``, whose clock arrives at 146.2 ps after five delay
buffers, against 111.5 ps at the launching flop, and whose hold time is
50 ps. The two macros of the unit are ``fakeram7_2048x39``.

The 21 macros of the counter unit are ``fakeregfile_128x64``. Its worst
setup path at WC runs from the ``pipe_en`` input through the address logic
to the read address of a macro (74.0 ps). It passes through 18 buffers from
hold repair, because the macro clock pins are reached late (310 ps at BC,
against 149 ps at a launching flop). The worst hold path at BC (3.5 ps)
ends at the write data of a macro.

The scrubber row is the version whose error count sum takes two registered
stages. Its ``ScrubCountW`` is the value the top level passes. The merge
has no other parameter, because its widths follow from the package. Its
hold slack at WC (9.9 ps) is the removal check of a tag flop against
``rst_n``. In the TCAM command unit the hold slack at WC (11.0 ps) runs from
the input ``cmd_tcam_image[187]`` through two cells to a flop whose clock
arrives at 143.8 ps.

The command unit passed in its second attempt, under set C with a port
latency of 65 ps to 150 ps. Hold repair in clock tree synthesis inserted
857 buffers for 833 endpoints below the 20 ps target, and detailed routing
took 58 minutes. After routing its clock sinks arrive at 79.3 ps to
124.6 ps at BC and 146.7 ps to 207.9 ps at WC, later than at the latency
measurement before repair (66.9 ps to 148.1 ps). The maximum of 150 ps is
therefore below the latest routed sink, so the setup at its inputs is
harder than from the ideal edge by 150 ps but not by the full latency. Its
first attempt, under set A, stopped in clock tree synthesis at the buffer
limit of hold repair, with 1,492 endpoints below the target (the worst at
-110.6 ps at inputs of the command image) and -58.7 ps left after 3,125
buffers. A run with the table of set C, but with the port latency given as
a network latency, ended the same way (1,492 endpoints, 3,125 buffers).
Tree synthesis marks the virtual clock propagated, and its network latency
is then dropped, so the port latency is given as a source latency.

The vector command unit has 2,414 pins and 492 synthesized cells. Its
fourth attempt, under set C at 6 % utilization, is the run in the table,
and the pin placer had 2,800 positions for it on M4 and M5. The first
attempt stopped at pin placement with 2,414 pins for 1,632 positions
(PPL-0024). The second, with the signal pins also on M6 and M7, routed
every net with setup slack of 828.4 ps at WC and hold slack of 57.4 ps and
37.7 ps, but left two spacing violations between the clock pin and signal
pins on M7. The third, with signal pins on M4, M5 and M6, had 2,228
positions and stopped at pin placement. The pin layers of the second and
third attempts were given on the command line.

The error report, the lane configuration and the decoder of the engine hold
no flop, so their figures are those of the paths from their inputs to their
outputs. The first two have no ``clk`` port and are timed against a clock
without a source. In the error report the worst path at WC runs through
the 34 stages of the search for the last lane that reported an error,
inside the 1,111 ps that the two port delays leave.

The routed cell count of the ingress unit is about twice the synthesized
count. The flow buffers its ports (1,204 input and 1,269 output buffers),
and clock tree synthesis inserts 1,222 hold buffers for the 1,130 endpoints
that missed hold before repair.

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
     - Settings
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
   * - ``dacl_chunk_table``
     - None
     - A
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
     - Whole, one of the 13 chunk tables of a tile.
   * - ``dacl_tile_report``
     - None
     - A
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
     - Whole, the one report of a tile.
   * - ``dacl_tile_vectors``
     - ``VectorChunks=2``
     - A
     - 17,900
     - 20,653
     - 4
     - 5,854.1
     - 20.5 %
     - 460.8
     - 810.4
     - 77.8
     - 35.5
     - 0
     - 143,459
     - 2 of the 13 chunks, each with its two vector RAMs, SECDED, engine port
       and scrub. The AND over 13 chunks is deeper than over 2.
   * - ``dacl_tile``
     - ``VectorChunks=2``
     - D
     - 24,595
     - 30,580
     - 8
     - 8,077.6
     - 20.9 %
     - 309.9
     - 951.9
     - 53.4
     - 27.6
     - 0
     - 248,849
     - The whole tile at 2 of the 13 chunks of its vector path, with all 13
       chunk tables, the report and the tile's own logic. The AND over 13
       chunks is deeper than over 2.
   * - ``dacl_port_range``
     - ``ListBoundaries=11``
     - A
     - 21,651
     - 26,074
     - 0
     - 3,015.5
     - 22.0 %
     - 223.4
     - 989.6
     - 71.8
     - 38.2
     - 0
     - 144,986
     - Every structure of the unit at 11 of the 127 boundaries per list.
       Selects and encoders over a list are shallower than at full size.
   * - ``dacl_tcam``
     - ``TcamEntries=2``
     - A
     - 17,946
     - 22,915
     - 0
     - 2,967.0
     - 22.2 %
     - 699.4
     - 1,009.3
     - 31.3
     - 36.3
     - 0
     - 163,448
     - Every structure at 2 entries, against 16 in the 3-tile build and 64 at
       full size.
   * - ``dacl_prio_slice``
     - ``SliceSlots=16``
     - D
     - 14,341
     - 15,430
     - 0
     - 1,994.3
     - 20.8 %
     - 599.6
     - 936.0
     - 45.5
     - 30.8
     - 0
     - 71,425
     - 16 of 256 slots with their records in both banks and the four tree
       stages. The master copy is in flops, not a macro.
   * - ``dacl_prio_resolve``
     - ``NumTiles=1``, ``SliceSlots=16``
     - A
     - 16,460
     - 18,355
     - 0
     - 2,375.9
     - 21.2 %
     - 460.4
     - 933.0
     - 31.6
     - 25.9
     - 0
     - 77,971
     - One slice as in the row above, the merge and the resolver's own logic.
   * - ``dacl_update_lane_meta``
     - ``LaneTiles=1``
     - A
     - 7,068
     - 10,431
     - 2
     - 1,508.0
     - 23.2 %
     - 358.1
     - 930.6
     - 9.9
     - 7.8
     - 0
     - 59,374
     - Whole, at the lane size of the 3-tile top.
   * - ``dacl_update_lane_vector``
     - None
     - A
     - 11,173
     - 14,241
     - 0
     - 1,429.3
     - 23.1 %
     - 226.6
     - 715.8
     - 26.9
     - 31.6
     - 0
     - 74,082
     - Whole.
   * - ``dacl_update_lane``
     - ``LaneTiles=1``, ``LaneIds=16``
     - B
     - 14,329
     - 18,078
     - 2
     - 2,623.1
     - 21.8 %
     - 656.0
     - 902.1
     - 49.7
     - 16.2
     - 0
     - 74,603
     - 16 of the 64 vector IDs, with the metadata macros and ports of the
       full lane.


Each reduction is a parameter of the unit whose default is the package
value that the top level uses, so every build of the design is unchanged by
it, and the reduced values serve layout only. A value outside the range a
unit accepts stops elaboration. Each reduced configuration was linted alone
with Verilator and slang, without warnings. Each configuration is tested at its value by the tests of the
pytest marker ``reduced`` (``doc/testplan.rst``, section 3.2), and every
case of the tile and port range testbenches passes there. ``dacl_tile`` passes
``VectorChunks`` on to its vectors, its report and its checker, so the tile
itself can be laid out at 2 chunks. Its first run at that size was stopped
by the out-of-memory killer in detailed routing while other flows shared the
machine. The run in the table is the second, made alone on the machine with
the reference sink of section 2 at commit 94c30e3. Clock tree synthesis
found 345 endpoints below the hold target and inserted 2,239 hold buffers,
where the first run, timed from the ideal edge, inserted 5,399 for 1,727
endpoints. Detailed routing ended its iterations at 7,178, 1,126, 783, 18,
3, 3 and 0 violations in 44 minutes with a peak of 12.6 GB, and the whole
flow took 70 minutes with 4 threads. The routed clock sinks arrive at
133.8 ps to 280.2 ps at BC and 219.9 ps to 374.4 ps at WC, and the
reference sink at 138.4 ps and 224.9 ps. The slice at 16 slots was laid out
again on the sources with the sweep that steps over a record under
rebuild. The figures of the resolver at 16 slots predate that sweep. Its
run on the current sources had 16,340 synthesized cells and passed clock
tree synthesis with 417 hold buffers for 294 endpoints below the target.
After global routing its worst slack over both corners was 281.4 ps for
setup and 31.7 ps for hold. Detailed routing was stopped for lack of time
at 90 % of its first iteration, at 2,551 violations, so that run has no
routed figure. The figures of the port range at 11 boundaries predate the
sweep that moves to the next list after each count record, and it has not
been laid out again.

The sizes measured by ``make synth-unit`` for the choice of each reduced
value are given in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Cells
   * - ``dacl_tile_vectors``
     - ``VectorChunks`` 2, 3, 13
     - 17,970, 26,302, 108,776
   * - ``dacl_prio_slice``
     - ``SliceSlots`` 16, 32, 64, 256
     - 14,331, 27,331, 50,878, 117,103
   * - ``dacl_update_lane``
     - ``LaneIds`` 16, 32, 64
     - 14,299, 26,059, 49,877
   * - ``dacl_cmd_queue``
     - ``CmdQueueWords`` 14, 16, 32
     - 23,676, 25,569, 40,845
   * - ``dacl_port_range``
     - ``ListBoundaries`` 11, 15, 127
     - 21,611, 27,903, 206,820

The port range was laid out again on the current sources, whose written
flags of the boundary lists are held twice. Against the earlier layout
(21,502 cells, setup slack 294.5 ps at WC) it has 149 more cells and
71.1 ps less setup slack at WC. Its worst setup path at WC runs from
``engine_range_req[37]`` to ``edit_count_check_q[0]``. A record select or
an interval encoder over 11 boundaries is 4 levels deep where 127 need 7,
so the setup slack of the full unit is expected to be smaller than in this
run. The full unit has been timed only after synthesis
(``doc/timing.rst``).

The TCAM at two entries keeps the content and bank check bits, both banks,
the repair and the match of every entry. Its detailed routing took 27
iterations (5,373 violations in the first, one left from the fifth to the
26th). The selection over 16 or 64 entries is deeper than over two.

The slice at 16 slots keeps its four registered minimum-tree stages and
fills short groups with invalid leaves, so its latency is that of the full
slice. Below 128 slots the RAM wrapper builds the master copy from flops
instead of a macro, so the paths of the master macro are not represented.
Against its earlier layout under set A (14,411 cells, setup slack 542.8 ps
and hold slack 6.6 ps at WC) the slice has 70 fewer cells and 56.8 ps more
setup slack at WC. Clock tree synthesis inserted 39 hold buffers for 70
endpoints below the 20 ps target, and the hold slack at WC is now 45.5 ps.
Detailed routing took 57 minutes with a peak of 6.1 GB. The
resolver run at one tile holds one such slice, the merge and the
resolver's own logic. The merge keeps slot numbers at the package width,
so the slice's slot outputs are widened for it.

The lane at 16 IDs keeps the 6-bit IDs on every port and the two
``fakeregfile_128x64`` macros of its metadata, so its ports are those of
the full lane. Its own logic, outside the two sub-units, is about 32,000
of the 49,877 cells at full size, and nearly all of it is repeated per ID
(``doc/timing.rst``, section 4.2). The engine checker bound to the lane
takes ``LaneIds`` and elaborates at 16 IDs. The lane's first run, before the hold margin of section 1, missed hold by
1.7 ps at WC on one endpoint, a path from the input
``engine_lane_inject_mask[2]`` through the check-bit flip to the write data
of a metadata macro whose clock arrives 214.6 ps late. The second run, with
the clock pin and the hold margin, passed. The sub-units ``dacl_update_lane_meta`` and
``dacl_update_lane_vector`` were also laid out whole, at ``LaneTiles=1``,
the value of every lane of the 3-tile top. The metadata unit's hold slack
of 9.9 ps at WC and 7.8 ps at BC are both at the metadata macros.

The chunk table and the tile report are laid out whole, and the tile holds
13 chunk tables and one report. The two macros of the chunk table are
``fakeregfile_128x64``, and its hold slack is 3.4 ps at WC and 4.5 ps at
BC.

The first run of the tile vectors was stopped by the out-of-memory killer
of the machine in detailed routing, at 7.2 GB, while other flows held most
of the memory. The run in the table is the second, which took 55 minutes
with a peak of 7.9 GB. It and every other run of this section except the
lane and the slice were made before the clock pin placement and the hold
margin of section 1.

6 Units Not Laid Out
====================

The runs in the following table have not passed ``syn/pnr_check.py``.
Each row gives the attempts and the best figures reached. Slack figures of
a run that stopped before routing are the worst over both corners after
global routing, with parasitics estimated from the global routes, not
extracted figures. A run still going when this table was written is
given with the last stage it had reached.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Parameters
     - Attempts and best figures
   * - ``dacl_cmd_queue``
     - ``CmdQueueWords=16``
     - Two attempts, both stopped in clock tree synthesis when hold
       repair reached its buffer limit (RSZ-0060), so neither has a
       route, slack or DRC figure. The first, under set A, had 3,489
       endpoints below the hold target before repair and inserted
       6,104 hold buffers. An earlier start was stopped in synthesis
       to free memory for other runs. The second, under set C with a
       port latency of 80 ps to 215 ps, had 2,625 endpoints below the
       target, the worst at -172.0 ps (the removal check of
       ``queue_regs_cmd_level[2]`` against ``rst_n``), and inserted
       6,096 buffers. The worst hold slack was then 14.3 ps, short of
       the 20 ps target, at a write-data pin of a
       ``fakeregfile_64x64`` macro. The third attempt, under set D with
       the reference sink of section 2, had 26,389 synthesized cells and
       passed clock tree synthesis with 17 endpoints below the target
       before repair, the worst at 17.2 ps, and 17 hold buffers, after
       which the worst hold slack was 20.1 ps. The slack before repair
       equals the figure read at BC from the measured tree under these
       constraints. After global routing its worst slack was 401.9 ps
       for setup and 20.7 ps for hold. Detailed routing was resumed
       from the routing guides of that run, and its first iteration ended
       at 7,898 violations with the router at about 11 GB. It has no
       routed, extracted or DRC figure, and after three attempts it is
       listed here with the figures above.
   * - ``dacl_update_rebuild``
     - ``NumTiles=3``
     - Two attempts. The first stopped at pin placement, with 7,686
       pins for 7,256 positions (PPL-0024). The second, with the
       clock pin and the hold margin of section 1 and the signal pins
       also on M6 (given on the command line, not part of
       ``syn/config.mk``), placed its pins on 9,962 positions and had
       12,259 synthesized cells. After global routing it had no hold
       violation and 521.4 ps of setup slack at WC. Detailed routing
       left three shorts between signal pins at the left edge of the
       core after 11 iterations, and the run was stopped there for
       lack of time. A third attempt, under set C at 10 %
       utilization with the signal pins on M4 and M5 (10,176
       positions), passed clock tree synthesis with 185 hold buffers
       for 102 endpoints below the target. After global routing its
       worst slack was 431.9 ps for setup and 41.4 ps for hold.
       Detailed routing was stopped for lack of time after about 10
       minutes, at 539 violations halfway through an iteration. It was
       made again from synthesis under the same settings (set D, which
       for this unit gives the constraints and floorplan of set C), with
       the same 102 endpoints and 185 hold buffers in clock tree
       synthesis. Its detailed routing ended the first iteration with
       3,401 violations and the second with 412. In the third, at 398
       violations and 78 minutes into detailed routing, the router was
       stopped by the out-of-memory killer of the machine at 9.3 GB, while
       two other flows and other jobs held the rest of the memory. The
       unit has no routed figure, and after three attempts it is listed
       here with the figures above.

The hold failures of clock tree synthesis come from the input constraint.
Under sets A and B the minimum input delay of 111.1 ps is counted from the
ideal clock edge, while the clock of the capturing flops arrives 70 ps to
310 ps later through the tree. In the block the inputs of a unit are driven
by flops of another unit whose clock arrives as late, so that constraint is
pessimistic for hold at inputs. The repair buffers most of these paths, and
in the command queue and the command unit, where thousands of flops and
macro pins take inputs directly, it reaches its buffer limit first.

The port latency of set C removed part of that pessimism, but less than
intended. One minimum latency served both corners, and it was measured
without wire parasitics, so the command queue got 80 ps where its tree
gives 231.7 ps at BC and 339.2 ps at WC. On the measured tree, read with
placement parasitics, those constraints left 2,382 endpoints at BC and
2,422 at WC below the 20 ps target before repair. The reference sink of
set D launches the inputs at the clock of the unit at each corner. On the
same tree and without the allowance it left one endpoint below the target
at BC and none at WC, and with the allowance the third attempt had 17.

The units in the following table have no layout at any size, so they have
not been shown to route or to meet 450 MHz at both corners after layout.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Status
   * - ``dacl_update_engine``
     - Its sub-units but the rebuild and the tile port are laid out
       (sections 4 and 5), and its own logic is not. At one tile it holds
       13 lanes of about 50,000 cells, so a run needs a reduced lane count,
       which the engine does not offer.
   * - ``dacl_update_tile_port``
     - It has 21,233 synthesized cells and 7,329 pins, and holds the table
       sequencer and the rebuild. Its first attempt (``NumTiles=3``, set C
       at 20 % utilization, without a port latency entry) placed its pins
       on 9,920 positions and passed clock tree synthesis with 3,493 hold
       buffers for 1,140 endpoints below the target. It was stopped in
       global routing for lack of time. The second attempt, under set D
       with the reference sink of section 2 at 20 % utilization, passed
       clock tree synthesis with no endpoint below the hold target and
       no hold buffer. After global routing its worst slack was
       134.8 ps for setup and 29.0 ps for hold. Detailed routing was
       resumed from the routing guides of that run. Its first iteration
       held 5,109 violations at 90 % of the core, and the router held
       about 10 GB when it was stopped to leave memory to a CI run. The
       unit has no routed figure, and after two attempts it is listed
       here with the figures above.
   * - ``dacl_top``
     - The full block has not been laid out at any size. At one tile and 16
       TCAM entries it has 1,302,640 cells (``doc/timing.rst``, section
       6.1).
