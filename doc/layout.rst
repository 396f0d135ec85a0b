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
constraints and floorplan. The rows of sections 4 and 5 marked "not
rerun" were made under an earlier set.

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
       and its check (section 3)
   * - E
     - As D, with a minimum input delay of 32 ps in place of 111.1 ps and
       its check (section 3). These are the current settings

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
     - 555.5 ps maximum, 32 ps minimum, from ``core_clock_ports``
   * - Input delay, unit with a reference sink
     - 555.5 ps maximum, 32 ps less the allowance of the unit minimum,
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

The minimum input delay is 32 ps from that launch, the fastest
clock-to-output delay of a flip-flop in the BC Liberty
(``DFFHQNx1_ASAP7_75t_R``, 32.22 ps). Every path to an input starts at a
flop or macro of the driving unit, clocked as the launch, and the macros
are slower (218 ps). Every unit is laid out with a minimum output delay of
0 ps, so a larger minimum input delay would credit the inputs with hold
time that no driving unit is checked for.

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
tile port, the tile, the TCAM command unit and the ingress unit were read
by ``syn/pnr_latency_cts.tcl`` from the tree of their ``make pnr-latency``
runs. The script prints the earliest and latest sink at each corner, so for
the TCAM command unit, whose earliest sinks at BC and WC differ, the
arrival of the reference sink at WC was not read. Those of the command queue were read, with the
same placement parasitics, from the tree of an earlier run of the unit on
the same unit sources, made under set A and stopped after clock tree
synthesis. Its routed tree under set D put the earliest sink at WC
22.7 ps ahead of the reference sink, more than the 20 ps allowance, so its
allowance is now 30 ps (section 6). A ``$`` in a flop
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
     - 30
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
   * - ``dacl_update_tcam_cmd``
     - None
     - ``bank_bits_q[0]$_DFFE_PN0P_/CLK``
     - 74.9
     - Not read
     - 140.7
     - 20
   * - ``dacl_ingress``
     - None
     - ``ingress_extract_beat_p0[240]$_DFFE_PP_/CLK``
     - 89.6
     - 153.1
     - 153.1
     - 20
   * - ``dacl_key_extract``
     - None
     - ``l3_p3[0]$_DFFE_PN0P_/CLK``
     - 107.1
     - 173.6
     - 173.6
     - 20
   * - ``dacl_action_format``
     - ``NumTiles=3``, ``TcamEntries=16``
     - ``clk`` of the action macro of column 1 (``g_column[1].u_ram.g_macros.g_group[1].g_used.g_row[0].g_col[0].g_2048x39.u_macro``)
     - 214.6
     - 291.9
     - 291.9
     - 20
   * - ``dacl_update_cmd``
     - ``NumTiles=3``, ``TcamEntries=16``
     - ``cmd_range_req[37]$_DFF_PN0_/CLK``
     - 101.8
     - 169.6
     - 169.6
     - 20

The key extractor, the action formatter and the command unit reached the
buffer limit of hold repair (RSZ-0060) in clock tree synthesis under set E,
timed from the ideal edge or, for the command unit, from its port latency
entry, so each was given a reference sink from ``make pnr-latency`` on the
release sources. No unit has a port latency entry at present.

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
port delays of the final constraints (``6_final.sdc``), the synthesis
statistics and the metrics of the route and final steps. A run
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
  each corner, and the arrival is reported at both corners;
- the largest minimum input delay of the final constraints, with the
  allowance of a reference sink added back, is no more than the fastest
  clock-to-output delay of a flip-flop, which the check reads from the BC
  Liberty of the flip-flops, and no minimum output delay is positive.

The corner report also lists the earliest and latest clock sink at each
corner, the latency of ``core_clock_ports`` and the arrival at the
reference sink, and the check prints them.

``make pnr-unit`` fails when the flow or the check fails, and ``make pnr``
fails when any run fails.

4 Results
=========

Every unit in the following table was laid out whole by ``make pnr-unit``
with the unit and parameters of its row. The run column gives the set of
section 1 and the commit of the run. A run under set E passed
``syn/pnr_check.py``, and the sources of each unit at the commit named are
those of the release. A row marked "not rerun" gives the figures of an
earlier run under the set named, whose minimum input delay of 111.1 ps no
driving unit holds (section 2), so it does not show the unit laid out under
the current constraints. ``make pnr`` itself has not been run with its
whole list, so each row is a run of its entry made alone by ``make
pnr-unit``. Cells are counted after synthesis and after routing (tap, tie,
buffer and hold cells included, fill cells excluded). Area is the placed
cell and macro area, and utilization is that area over the core area. Slack
is the worst slack after extraction, in ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Run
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
     - E, ``1509d34``
     - 5
     - 28
     - 0
     - 2.0
     - 49.1 %
     - 1,472.7
     - 1,576.9
     - 24.8
     - 25.4
     - 0
     - 16
   * - ``dacl_epoch_ctrl``
     - None
     - E, ``1509d34``
     - 184
     - 290
     - 0
     - 27.9
     - 23.6 %
     - 972.0
     - 1,044.1
     - 25.0
     - 25.4
     - 0
     - 417
   * - ``dacl_ingress``
     - None
     - E, ``1509d34``
     - 4,361
     - 7,783
     - 0
     - 992.4
     - 26.3 %
     - 396.1
     - 777.3
     - 49.0
     - 22.9
     - 0
     - 36,765
   * - ``dacl_action_format``
     - ``NumTiles=3``, ``TcamEntries=16``
     - E, ``5f249ce``
     - 5,251
     - 8,897
     - 2
     - 7,599.0
     - 20.4 %
     - 481.5
     - 800.9
     - 21.7
     - 11.1
     - 0
     - 42,919
   * - ``dacl_counters``
     - ``NumTiles=3``, ``TcamEntries=16``
     - A, not rerun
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
     - E, ``5f249ce``
     - 12,342
     - 14,640
     - 0
     - 2,037.5
     - 22.1 %
     - 738.4
     - 918.5
     - 51.6
     - 26.9
     - 0
     - 81,266
   * - ``dacl_prio_merge``
     - ``NumTiles=3``
     - E, ``1509d34``
     - 3,767
     - 5,997
     - 0
     - 643.4
     - 25.9 %
     - 222.5
     - 730.6
     - 44.2
     - 26.5
     - 0
     - 18,981
   * - ``dacl_regs``
     - ``NumTiles=3``, ``TcamEntries=16``, ``ErrSources=11``,
       ``ScrubCountW=12``
     - D, not rerun
     - 10,798
     - 16,334
     - 0
     - 1,802.1
     - 25.0 %
     - 912.8
     - 1,017.7
     - 40.1
     - 33.2
     - 0
     - 69,605
   * - ``dacl_scrubber``
     - ``NumTiles=3``, ``TcamEntries=16``, ``ScrubCountW=12``
     - E, ``1509d34``
     - 1,979
     - 2,797
     - 0
     - 302.1
     - 23.6 %
     - 1,024.1
     - 1,373.0
     - 25.2
     - 23.7
     - 0
     - 6,891
   * - ``dacl_update_decode``
     - ``NumTiles=3``, ``TcamEntries=16``
     - E, ``1509d34``
     - 328
     - 566
     - 0
     - 45.6
     - 28.8 %
     - 622.0
     - 886.4
     - 120.4
     - 73.9
     - 0
     - 1,374
   * - ``dacl_update_scrub``
     - ``NumTiles=3``
     - E, ``1509d34``
     - 512
     - 1,022
     - 0
     - 95.9
     - 29.6 %
     - 670.5
     - 910.8
     - 18.9
     - 22.7
     - 0
     - 3,909
   * - ``dacl_update_bound_scan``
     - ``NumTiles=3``
     - E, ``ea3ab9e``
     - 608
     - 1,056
     - 0
     - 99.7
     - 27.4 %
     - 722.5
     - 933.0
     - 32.1
     - 29.8
     - 0
     - 3,155
   * - ``dacl_update_bound_cmd``
     - ``NumTiles=3``
     - E, ``ea3ab9e``
     - 1,324
     - 2,175
     - 0
     - 203.6
     - 26.1 %
     - 620.2
     - 888.9
     - 21.0
     - 26.1
     - 0
     - 6,028
   * - ``dacl_update_err_report``
     - None
     - E, ``1509d34``
     - 739
     - 999
     - 0
     - 95.6
     - 23.2 %
     - 226.5
     - 704.6
     - 113.3
     - 71.0
     - 0
     - 2,599
   * - ``dacl_update_profile``
     - ``NumTiles=3``
     - E, ``ea3ab9e``
     - 1,083
     - 1,295
     - 0
     - 127.4
     - 21.3 %
     - 845.0
     - 990.5
     - 28.3
     - 21.7
     - 0
     - 3,528
   * - ``dacl_update_lane_config``
     - None
     - E, ``1509d34``
     - 1,288
     - 2,546
     - 0
     - 196.6
     - 32.9 %
     - 520.4
     - 823.2
     - 120.8
     - 75.0
     - 0
     - 10,507
   * - ``dacl_update_table_seq``
     - ``NumTiles=3``
     - D, not rerun
     - 9,681
     - 20,182
     - 0
     - 2,042.8
     - 31.1 %
     - 339.4
     - 721.6
     - 36.8
     - 33.0
     - 0
     - 169,846
   * - ``dacl_update_tcam_cmd``
     - None
     - E, ``ea3ab9e``
     - 2,191
     - 4,811
     - 0
     - 543.5
     - 29.0 %
     - 679.1
     - 900.9
     - 29.7
     - 17.7
     - 0
     - 15,573
   * - ``dacl_update_profile_cmd``
     - ``NumTiles=3``
     - E, ``ea3ab9e``
     - 296
     - 471
     - 0
     - 40.2
     - 24.6 %
     - 764.0
     - 957.2
     - 19.6
     - 22.7
     - 0
     - 965
   * - ``dacl_update_vector_cmd``
     - ``NumTiles=3``
     - E, ``ea3ab9e``
     - 356
     - 870
     - 0
     - 70.6
     - 9.4 %
     - 811.1
     - 974.5
     - 20.9
     - 21.6
     - 0
     - 3,762
   * - ``dacl_update_cmd``
     - ``NumTiles=3``, ``TcamEntries=16``
     - C, not rerun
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


The error report, the lane configuration and the decoder of the engine hold
no flop, so their figures are those of the paths from their inputs to their
outputs. The first two have no ``clk`` port and are timed against a clock
without a source.

The TCAM command unit and the ingress unit take their input delays from a
reference sink (section 2), measured by ``make pnr-latency`` at
``3686a5f``. Timed from the ideal edge, hold repair in clock tree synthesis
reached its buffer limit (RSZ-0060) in both. Under set E it found 284
endpoints below the target in the TCAM command unit and inserted 278 hold
buffers, and 434 in the ingress unit with 411 buffers. The command queue
found 932 and inserted 3,490, and its detailed routing ended its iterations
at 9,191, 1,806, 1,148, 53, 11, 3, 3 and 0 violations, with a peak of
13.9 GB and 57 minutes for the whole flow at 4 threads. The routed tree of
the command queue reaches its reference sink at 239.5 ps at WC and its
earliest sink at 218.0 ps, within the 30 ps allowance.

The register block runs with ``ErrSources=11``, the value of the 3-tile top
level, where the resolver reports two errors of each kind per cycle. The
vector command unit has 2,414 pins and runs at 6 % utilization (section 1).

5 Reduced and Sub-Unit Runs
===========================

A unit of more than about 40,000 cells after synthesis is laid out at
reduced parameters or as its sub-units. These runs use the flow,
constraints and checks of sections 1 to 3 and were made by ``make
pnr-unit`` with the unit and parameters of their rows, which are also
entries of ``make pnr``. The columns are those of section 4, and the last
column states how far the run stands for the unit at full size. The run
column is that of section 4.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Run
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
     - E, ``1509d34``
     - 2,596
     - 3,905
     - 2
     - 969.5
     - 21.7 %
     - 624.7
     - 1,111.4
     - 85.7
     - 37.1
     - 0
     - 15,742
     - Whole, one of the 13 chunk tables of a tile.
   * - ``dacl_tile_report``
     - None
     - E, ``1509d34``
     - 4,827
     - 6,546
     - 0
     - 666.2
     - 23.9 %
     - 116.7
     - 959.7
     - 48.4
     - 28.9
     - 0
     - 25,814
     - Whole, the one report of a tile.
   * - ``dacl_tile_vectors``
     - ``VectorChunks=2``
     - A, not rerun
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
     - E, ``1509d34``
     - 24,595
     - 31,095
     - 8
     - 8,115.2
     - 21.0 %
     - 314.6
     - 967.0
     - 12.2
     - 14.9
     - 0
     - 249,594
     - The whole tile at 2 of the 13 chunks of its vector path, with all 13
       chunk tables, the report and the tile's own logic. The AND over 13
       chunks is deeper than over 2.
   * - ``dacl_port_range``
     - ``ListBoundaries=11``
     - E, ``ea3ab9e``
     - 22,379
     - 28,611
     - 0
     - 3,218.3
     - 23.0 %
     - 130.5
     - 941.9
     - 72.9
     - 30.8
     - 0
     - 158,929
     - Every structure of the unit at 11 of the 127 boundaries per list.
       Selects and encoders over a list are shallower than at full size.
   * - ``dacl_tcam``
     - ``TcamEntries=2``
     - A, not rerun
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
     - D, not rerun
     - 14,265
     - 15,559
     - 0
     - 2,003.7
     - 21.0 %
     - 524.8
     - 916.0
     - 53.6
     - 25.1
     - 0
     - 71,611
     - 16 of 256 slots with their records in both banks and the four tree
       stages. The master copy is in flops, not a macro.
   * - ``dacl_prio_resolve``
     - ``NumTiles=1``, ``SliceSlots=16``
     - D, not rerun
     - 17,563
     - 18,956
     - 0
     - 2,422.4
     - 20.8 %
     - 326.8
     - 913.7
     - 50.3
     - 31.9
     - 0
     - 81,052
     - One slice as in the row above, the merge and the resolver's own logic.
   * - ``dacl_update_lane_meta``
     - ``LaneTiles=1``
     - E, ``a060421``
     - 7,068
     - 11,463
     - 2
     - 1,583.8
     - 24.4 %
     - 356.3
     - 877.6
     - 83.5
     - 25.8
     - 0
     - 59,976
     - Whole, at the lane size of the 3-tile top.
   * - ``dacl_update_lane_vector``
     - None
     - D, not rerun
     - 11,173
     - 14,252
     - 0
     - 1,428.4
     - 23.1 %
     - 223.2
     - 713.9
     - 36.8
     - 31.1
     - 0
     - 74,274
     - Whole.
   * - ``dacl_update_lane``
     - ``LaneTiles=1``, ``LaneIds=16``
     - D, not rerun
     - 14,605
     - 18,315
     - 2
     - 2,657.3
     - 21.8 %
     - 680.8
     - 915.2
     - 33.2
     - 31.1
     - 0
     - 73,580
     - 16 of the 64 vector IDs, with the metadata macros and ports of the
       full lane.
   * - ``dacl_cmd_queue``
     - ``CmdQueueWords=16``
     - E, ``a060421``
     - 26,389
     - 34,226
     - 14
     - 7,249.6
     - 21.5 %
     - 381.4
     - 731.8
     - 82.7
     - 12.0
     - 0
     - 301,725
     - Both queues at 16 of their 32 words, with the prefetch, SECDED and
       scrub ports of the full queues.


Each reduction is a parameter of the unit whose default is the package
value that the top level uses, so every build of the design is unchanged by
it, and the reduced values serve layout only. A value outside the range a
unit accepts stops elaboration. Each reduced configuration was linted alone
with Verilator and slang, without warnings. Each configuration but the TCAM
at 2 entries is tested at its value by the tests of the pytest marker
``reduced`` (``doc/testplan.rst``, section 3.2). ``dacl_tile`` passes
``VectorChunks`` on to its vectors, its report and its checker, so the tile
itself can be laid out at 2 chunks. Its run under set E was made at
``1509d34`` beside small unit runs. Clock tree synthesis found 523
endpoints below the hold target and inserted 2,794 hold buffers. Detailed
routing ended its iterations at 7,409, 1,199, 701, 23, 3, 1, 1 and 0
violations, the whole flow took 76 minutes with 4 threads, and the peak was
13.1 GB. The routed clock sinks arrive at 134.0 ps to 273.0 ps at BC and
220.3 ps to 367.0 ps at WC, and the reference sink at 139.9 ps and
226.6 ps.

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

A record select or an interval encoder of the port range over 11
boundaries is 4 levels deep where 127 need 7, and the selection of the TCAM
over 16 or 64 entries is deeper than over two, so the setup slack of these
units at full size is expected to be smaller than in their runs. The full
units have been timed only after synthesis (``doc/timing.rst``).

The slice at 16 slots keeps its four registered minimum-tree stages and
fills short groups with invalid leaves, so its latency is that of the full
slice. Below 128 slots the RAM wrapper builds the master copy from flops
instead of a macro, so the paths of the master macro are not represented.
The resolver run at one tile holds one such slice, the merge and the
resolver's own logic. The merge keeps slot numbers at the package width,
so the slice's slot outputs are widened for it.

The lane at 16 IDs keeps the 6-bit IDs on every port and the two
``fakeregfile_128x64`` macros of its metadata, so its ports are those of
the full lane. Its own logic, outside the two sub-units, is about 32,000
of the 49,877 cells at full size, and nearly all of it is repeated per ID
(``doc/timing.rst``, section 4.2). The sub-units ``dacl_update_lane_meta``
and ``dacl_update_lane_vector`` are also laid out whole, at
``LaneTiles=1``, the value of every lane of the 3-tile top.

The TCAM at 2 entries was laid out again at ``3686a5f`` and stopped by the
out-of-memory killer in its second detailed routing iteration, at 9.3 GB
with 5,729 violations after the first, while other flows shared the
machine, so its row gives the earlier run.

6 Units Not Laid Out
====================

The runs in the following table have not passed ``syn/pnr_check.py``
under set E. Each row gives the latest attempt and its best figures. The
attempts at the tile port unit and the rebuild unit were made under set D,
and neither unit has been attempted under set E. Slack figures of a
run that stopped before routing are the worst over both corners after
global routing, with parasitics estimated from the global routes.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Parameters
     - Latest attempt and best figures
   * - ``dacl_counters``
     - ``NumTiles=3``, ``TcamEntries=16``
     - Two attempts under set E on the release sources, at ``ea3ab9e`` and
       ``5f249ce``, both stopped in detailed placement (DPL-0036), which
       could not place one buffer (``wire4386``) inserted by the design
       repair after global placement. The unit has no routed figure under
       set E. Before placement ``make synth-unit`` at 12 tiles gives
       305.9 ps of setup slack (``doc/timing.rst``, section 3.1).
   * - ``dacl_update_cmd``
     - ``NumTiles=3``, ``TcamEntries=16``
     - Its attempt under set E at ``ea3ab9e``, with the port latency entry
       it then had, reached the buffer limit of hold repair in clock tree
       synthesis (RSZ-0060, 3,131 hold buffers). It now has a reference
       sink (section 2) and has not been laid out with it.
   * - ``dacl_update_tile_port``
     - ``NumTiles=3``
     - It has 21,233 synthesized cells and 7,329 pins, and holds the table
       sequencer and the rebuild. Its latest attempt, at ``3686a5f`` under
       set D with the reference sink of section 2, passed clock tree
       synthesis with no endpoint below the hold target and no hold
       buffer. Its detailed routing reached 70 % of the first iteration,
       at 3,764 violations and about 10 GB, beside the command queue at
       11 GB, and was stopped so that no two flows of that size shared the
       machine. An earlier attempt under the same settings stopped at
       5,109 violations in its first iteration to leave memory to a CI run.
       The unit has no routed figure.
   * - ``dacl_update_rebuild``
     - ``NumTiles=3``
     - It has 12,259 synthesized cells and 7,686 pins, at 10 %
       utilization. Its latest attempt, at ``3686a5f`` under set D, was
       stopped in clock tree synthesis, 8 minutes after its start, to leave
       the machine to the CI run. The attempt before it, under the same
       settings, passed clock tree synthesis with 185 hold buffers for 102
       endpoints below the target and had 431.9 ps of setup and 41.4 ps of
       hold slack after global routing. Its detailed routing ended the
       first iteration with 3,401 violations and the second with 412, and
       was stopped by the out-of-memory killer at 9.3 GB in the third, at
       398 violations, while two other flows held the rest of the memory.
       The unit has no routed figure.

The units in the following table have no layout of their own. Their cell
and flop counts were measured by ``make synth-unit`` at 3 tiles and 16
TCAM entries with every sub-unit as a black box (the engine) and by the
first Yosys step of ``make synth`` (the top-level glue at 3 tiles), both at
commit ``3686a5f``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Status
   * - ``dacl_update_engine``
     - Its own logic, outside its 49 sub-unit instances (39 lanes and 10
       other units), is 4,093 cells and no flop, the selects between the
       sub-units. Every sub-unit but the rebuild and the tile port is laid
       out (sections 4 and 5). The stock flow cannot lay out a unit with
       black-box instances. Its netlist reader rejects the parameter lists
       that the black boxes keep, and linking fails on an instance with no
       LEF (ORD-2013), so the flow stops in its synthesis step. An abstract
       (LEF and Liberty) of every sub-unit, taken from its own layout, is
       needed first, and the lane at 64 IDs and the tile port have none.
   * - ``dacl_top``
     - The glue outside its units is 6 cells and no flop at 3 tiles. The
       full block has not been laid out at any size, for the reason above,
       and at one tile and 16 TCAM entries it has 1,314,003 cells
       (``doc/timing.rst``, section 6.4).
