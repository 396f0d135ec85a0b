.. ===========================================================================
.. layout.rst : unit layouts on ASAP7 at both corners
.. ===========================================================================

=======================
Driffield-ACL Layout
=======================

1 Flow
======

The block is laid out unit by unit, because the reduced build of 3 tiles
and 16 TCAM entries is about two million cells, more than the flow routes
within the memory and time of the development machines. Each unit is taken
by the stock OpenROAD flow on the ASAP7 platform from RTL to a routed,
extracted layout, with the unit as the top level and its own ports as the
timing boundary. One flow configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) serve every run, and only the unit
and its parameter overrides are given on the command line:

.. code-block:: sh

   make pnr-unit UNIT=dacl_action_format PARAMS="NumTiles=3 TcamEntries=16"
   make pnr

``make pnr`` runs the list ``PNR_RUNS`` of the Makefile one unit after the
other and prints the checked figures of every run. Parameterized units run
at the layout size of 3 tiles and 16 TCAM entries. The settings that differ
between units, the core utilization and the reference sink of the inputs,
are held in tables of ``syn/config.mk`` and selected by the unit name.
``NAME`` gives a run its own folder, ``PNR_CORES`` sets the flow threads (2
by default) and ``PNR_SOURCE`` names another source tree to lay out. Every
run starts again from synthesis. The flow writes under ``build/pnr/``, and
nothing from it is committed.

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
       select, from its LEF and Liberty files, with a 2 um halo (4 um in
       the counters)
   * - Floorplan
     - Square core at 20 % utilization, 2 um margin, placement density 0.55.
       A lower utilization for the units of the second table below
   * - Pins
     - Signal pins on M4 and M5, at least one track apart. The clock pin on
       M7 at the middle of the top edge, placed first
       (``syn/pnr_clock_pin.tcl``)
   * - Hold repair
     - To 20 ps of hold slack (``HOLD_SLACK_MARGIN``)
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 0 C). The platform
       labels BC as 25 C, but its FF Liberty files are characterized at
       0 C
   * - Parasitics
     - OpenRCX extraction of the routed layout, one RC corner for both
       timing corners

The utilization is low because the action formatter holds a
``fakeram7_2048x39`` macro, which is 166.6 um tall and must fit in the
core. Pins may sit on adjacent tracks because the header ports of the
ingress unit (2,481 pins) need more positions than a core sized by cell
area has at two tracks. The counters place their 21 macros with a 4 um
halo, because at 2 um the channels between the macros hold no row or a
sliver of rows, too narrow for a buffer that design repair places among the
macro drivers.

The units in the following table have more pins than the edge of a 20 %
core holds even at one track, so their core is enlarged by a lower
utilization. Their pins stay on M4 and M5, because signal pins on M6 and M7
leave spacing violations against the clock pin and shorts at the core edge.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Positions at 20 %
     - Utilization
     - Positions at that utilization
   * - ``dacl_update_bound_cmd``
     - 2,542
     - 2,540
     - 18 %
     - 2,668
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

2 Constraints
=============

The constraints are given in the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,222 ps (450 MHz), propagated after clock tree synthesis
   * - Input delay, unit with a reference sink
     - 555.5 ps maximum. The minimum is 32 ps less the allowance of the
       unit. Both are counted from the arrival of ``core_clock`` at the
       reference sink
   * - Input delay, any other unit
     - 555.5 ps maximum and 32 ps minimum, from the virtual clock
       ``core_clock_ports`` (2,222 ps, no latency)
   * - Output delay, every output
     - 555.5 ps maximum and 0 ps minimum, from the ideal edge of
       ``core_clock``
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 3.898 fF
   * - Timing exceptions
     - None

The minimum input delay of 32 ps is the fastest clock-to-output delay of a
flip-flop in the BC Liberty (``DFFHQNx1_ASAP7_75t_R``, 32.22 ps). Every
path to an input of a unit starts at a flop or macro of another unit,
directly or through units without flops, or at an input of the block,
whose hold budget is also 32 ps (interface specification, section 2). The
macros are slower (218 ps). Every unit is laid out with a minimum output
delay of 0 ps, so a larger minimum input delay would credit the inputs
with hold time that no driving unit is checked for.

In the block the driving flops are clocked through the same tree as the
capturing flops. Counted from the ideal edge, the minimum input delay
leaves out that latency, and hold repair must delay every input by the
insertion latency of the unit. In a unit with a deep tree this can reach
the buffer limit of hold repair (RSZ-0060). The inputs of such a unit are
therefore counted from a reference sink, the clock pin of one of its own
flops or macros, as the propagated clock reaches it (``set_input_delay
-reference_pin``). Each corner then has its own latency, and setup and
hold at the inputs use the same sink. Before clock tree synthesis the sink
sees the ideal edge, so placement is timed as for a unit without a sink.

The reference sink is the earliest sink at BC reported by ``make
pnr-latency``. That target runs the flow of the unit to clock tree
synthesis without timing repair and prints the earliest and latest clock
sink at each corner by name, with wire parasitics estimated from the
placement (``syn/pnr_latency_cts.tcl``). The estimate serves only to choose
the sink, and the arrival used for timing is that of the tree of each run.
The minimum input delay is cut by an allowance, because another sink can be
first at WC and the tree of a run differs from the measured one. The
allowance is 20 ps, and 30 ps for the command queue, whose earliest sink at
WC leads its reference sink by more than 20 ps. A ``$`` in a flop name is
written ``?`` in ``syn/config.mk``, because the name passes through make
and the shell.

The reference sinks are given in the following table, with the arrival of
the rising clock edge at the sink and at the earliest sink of the unit, in
ps, in the routed layout of the run of section 4 or 5.

.. list-table::
   :header-rows: 1

   * - Unit
     - Reference sink
     - Allowance
     - Sink arrival BC
     - Earliest sink BC
     - Sink arrival WC
     - Earliest sink WC
   * - ``dacl_cmd_queue``
     - ``g_queue[0].u_ram.g_macros.hold_q[488]$_DFF_P_/CLK``
     - 30
     - 140.9
     - 134.9
     - 239.5
     - 218.0
   * - ``dacl_update_tile_port``
     - ``u_rebuild.rebuild_lane_count[270]$_DFFE_PN0P_/CLK``
     - 20
     - 114.2
     - 106.9
     - 200.0
     - 187.2
   * - ``dacl_ingress``
     - ``ingress_extract_beat_p0[240]$_DFFE_PP_/CLK``
     - 20
     - 74.5
     - 74.4
     - 137.5
     - 137.4
   * - ``dacl_update_tcam_cmd``
     - ``bank_bits_q[0]$_DFFE_PN0P_/CLK``
     - 20
     - 59.9
     - 56.3
     - 109.0
     - 105.8
   * - ``dacl_tile``
     - ``g_chunk[0].u_chunk_table.u_lookup_copy.g_macros.g_group[1].g_used.g_row[0].g_col[0].g_128x64.u_macro/rclk``
     - 20
     - 139.9
     - 134.0
     - 226.6
     - 220.3
   * - ``dacl_key_extract``
     - ``l3_p3[0]$_DFFE_PN0P_/CLK``
     - 20
     - 85.7
     - 84.6
     - 151.9
     - 151.0
   * - ``dacl_action_format``
     - ``g_column[1].u_ram.g_macros.g_group[1].g_used.g_row[0].g_col[0].g_2048x39.u_macro/clk``
     - 20
     - 98.5
     - 98.5
     - 152.4
     - 152.4
   * - ``dacl_update_cmd``
     - ``cmd_range_req[37]$_DFF_PN0_/CLK``
     - 20
     - 83.2
     - 82.4
     - 151.2
     - 150.2
   * - ``dacl_update_table_seq``
     - ``engine_write_q[1286]$_DFF_PN0_/CLK``
     - 20
     - 82.5
     - 81.0
     - 152.4
     - 149.5
   * - ``dacl_tcam``
     - ``content_q[326]$_DFFE_PN0P_/CLK``
     - 20
     - 98.5
     - 98.3
     - 167.4
     - 167.2

A unit without a reference sink takes its inputs from the virtual clock
``core_clock_ports``, whose minimum and maximum latency come from the port
latency table of ``syn/config.mk``. That table has no entry, so the inputs
of these units are timed from the ideal edge. Their hold at the inputs is
then pessimistic by the insertion latency of the unit, and their setup at
the inputs is optimistic by the same amount against a driving flop that
sees that latency. The outputs of every unit stay on the ideal edge,
because a delayed clock would add its latency to their setup budget.

In a unit ``rst_n`` is the synchronized reset that ``dacl_reset_sync``
releases on a clock edge, so it is timed like any other input, and the
recovery and removal checks of the flops it clears are included. In
``dacl_reset_sync`` itself ``rst_n`` is the asynchronous chip reset, and
timing it is pessimistic but harmless.

3 Checks
========

After the flow, ``syn/pnr_corners.tcl`` runs inside the final report step
on the extracted layout and writes ``6_corners.rpt``. The report gives the
worst setup and hold slack and the count of violating endpoints at each
corner, the earliest and latest clock sink at each corner, the latency of
``core_clock_ports``, the arrival at the reference sink, and the count of
signal nets with more than one pin and no wire. ``syn/pnr_check.py`` then
reads that report, the router's DRC report (``5_route_drc.rpt``), the final
constraints (``6_final.sdc``) and netlist (``6_final.v``), the synthesis
statistics, the metrics of the route and final steps and the reference sink
table of ``syn/config.mk``, and prints the figures. A run passes when all of
the following hold:

- every report and metric named above is present, every line of the corner
  report, the DRC report and the final constraints has a form that the
  check reads, and no line is repeated;
- every data input of the netlist has a minimum and a maximum input delay,
  and every output a minimum and a maximum output delay;
- the inputs are launched from one clock or pin. For a unit in the
  reference sink table this is its table pin on ``core_clock``, and the
  corner report gives the arrival at both corners with the allowance of the
  table. For any other unit it is a virtual clock, whose source latency is
  the latency of ``core_clock_ports`` in the corner report;
- the DRC count of the report equals the router's own count and is zero;
- no signal net is unrouted;
- the worst setup and hold slack at WC and at BC are zero or more, with no
  violating endpoint;
- the largest minimum input delay, with the allowance added back, is no
  more than the fastest clock-to-output delay of a flip-flop, which the
  check reads from the BC Liberty of the flip-flops, and no minimum output
  delay is positive;
- at each corner the arrival at the reference sink less the allowance is no
  later than the earliest clock sink;
- the minimum latency of the virtual clock is no later than the earliest
  clock sink of the unit and no more than its maximum.

``make pnr-unit`` removes the result file of the run
(``build/pnr/NAME.result.json``) before the flow. The check writes it again
with the figures and the failures of the run whenever it could read every
report. ``make pnr-unit`` fails when the flow or the check fails, and
``make pnr`` fails when any run fails.

4 Results
=========

Every unit in the following table was laid out whole by ``make pnr-unit``
with the unit and parameters of its row. A run column that names a commit
gives a run on the sources of that commit which passed
``syn/pnr_check.py``, and the sources of the unit at that commit are those
of the release. Every run of sections 4 and 5 was also checked, from its
reports, by the ``syn/pnr_check.py`` of the release, and passed. ``make
pnr`` has not been run with its whole list. Cells are counted after synthesis and after routing (tap,
tie, buffer and hold cells included, fill cells excluded). Area is the
placed cell and macro area, and utilization is that area over the core
area. Slack is the worst slack after extraction, in ps.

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
     - ``1509d34``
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
     - ``1509d34``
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
     - ``1509d34``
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
     - ``5f249ce``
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
     - ``42df1ab``
     - 8,979
     - 20,623
     - 21
     - 7,581.6
     - 21.5 %
     - 55.3
     - 738.6
     - 85.0
     - 38.4
     - 0
     - 162,648
   * - ``dacl_key_extract``
     - None
     - ``5f249ce``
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
     - ``1509d34``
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
     - ``9b3bffb``
     - 10,798
     - 18,383
     - 0
     - 1,951.6
     - 27.1 %
     - 809.4
     - 972.9
     - 69.6
     - 35.5
     - 0
     - 74,837
   * - ``dacl_scrubber``
     - ``NumTiles=3``, ``TcamEntries=16``, ``ScrubCountW=12``
     - ``1509d34``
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
     - ``1509d34``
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
     - ``1509d34``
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
     - ``ea3ab9e``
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
     - ``d3f5a36``
     - 1,321
     - 2,194
     - 0
     - 204.1
     - 23.8 %
     - 654.2
     - 901.0
     - 31.2
     - 27.8
     - 0
     - 5,871
   * - ``dacl_update_err_report``
     - None
     - ``1509d34``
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
     - ``ea3ab9e``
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
     - ``1509d34``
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
     - ``6a007a4``
     - 9,681
     - 19,193
     - 0
     - 1,970.7
     - 30.0 %
     - 169.1
     - 638.5
     - 45.1
     - 19.9
     - 0
     - 168,197
   * - ``dacl_update_rebuild``
     - ``NumTiles=3``
     - ``9b3bffb``
     - 12,259
     - 19,176
     - 0
     - 1,816.0
     - 12.7 %
     - 355.6
     - 763.4
     - 85.2
     - 37.8
     - 0
     - 122,884
   * - ``dacl_update_tile_port``
     - ``NumTiles=3``
     - ``9b3bffb``
     - 21,901
     - 31,327
     - 0
     - 3,410.1
     - 24.6 %
     - 74.5
     - 605.3
     - 42.1
     - 19.8
     - 0
     - 299,966
   * - ``dacl_update_tcam_cmd``
     - None
     - ``ea3ab9e``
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
     - ``ea3ab9e``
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
     - ``ea3ab9e``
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
     - ``9b3bffb``
     - 9,900
     - 17,004
     - 0
     - 1,827.0
     - 27.0 %
     - 303.8
     - 731.6
     - 39.8
     - 19.0
     - 0
     - 74,421

The error report, the lane configuration and the command decoder hold no
flop and have no ``clk`` port. Their figures are those of the paths from
their inputs to their outputs, timed against a clock without a source.

The register block runs with ``ErrSources=11``, the value of the 3-tile top
level, where the resolver reports two errors of each kind per cycle. The
vector command unit has 2,414 pins and runs at 6 % utilization
(section 1). The tile port unit holds the table sequencer and the rebuild
unit, so both are also laid out within it.

5 Reduced and Sub-Unit Runs
===========================

A unit of more than about 40,000 cells after synthesis is laid out at
reduced parameters or as its sub-units. These runs use the flow,
constraints and check of sections 1 to 3 and were made by ``make
pnr-unit`` with the unit and parameters of their rows, which are also
entries of ``make pnr``. They are given in the following table, whose
columns are those of section 4. The last column states how far the run
stands for the unit at full size.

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
     - ``1509d34``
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
     - ``1509d34``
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
     - ``91731a2``
     - 17,900
     - 21,463
     - 4
     - 5,912.0
     - 20.7 %
     - 178.6
     - 685.0
     - 82.6
     - 36.5
     - 0
     - 148,135
     - 2 of the 13 chunks, each with its two vector RAMs, SECDED, engine
       port and scrub. The AND over 13 chunks is deeper than over 2.
   * - ``dacl_tile``
     - ``VectorChunks=2``
     - ``1509d34``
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
     - ``24cafff``
     - 21,439
     - 27,573
     - 0
     - 3,166.7
     - 22.9 %
     - 47.6
     - 959.2
     - 82.2
     - 36.2
     - 0
     - 156,374
     - Every structure of the unit at 11 of the 127 boundaries per list.
       Selects and encoders over a list are shallower than at full size.
   * - ``dacl_tcam``
     - ``TcamEntries=2``
     - ``91731a2``
     - 18,334
     - 23,039
     - 0
     - 2,949.6
     - 22.1 %
     - 677.8
     - 915.0
     - 62.1
     - 28.7
     - 0
     - 163,951
     - Every structure at 2 entries, against 16 in the 3-tile build and 64
       at full size.
   * - ``dacl_prio_slice``
     - ``SliceSlots=16``
     - ``9b3bffb``
     - 14,265
     - 15,944
     - 0
     - 2,032.0
     - 21.3 %
     - 455.8
     - 858.4
     - 61.7
     - 25.7
     - 0
     - 72,109
     - 16 of 256 slots with their records in both banks and the four tree
       stages. The master copy is in flops, not a macro.
   * - ``dacl_prio_resolve``
     - ``NumTiles=1``, ``SliceSlots=16``
     - ``91731a2``
     - 17,563
     - 19,783
     - 0
     - 2,482.7
     - 21.3 %
     - 315.0
     - 869.0
     - 70.4
     - 31.8
     - 0
     - 82,773
     - One slice as in the row above, the merge and the resolver's own
       logic.
   * - ``dacl_update_lane_meta``
     - ``LaneTiles=1``
     - ``a060421``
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
     - ``691f675``
     - 11,180
     - 15,494
     - 0
     - 1,538.4
     - 24.5 %
     - 214.9
     - 727.0
     - 72.7
     - 32.8
     - 0
     - 81,440
     - Whole.
   * - ``dacl_update_lane``
     - ``LaneTiles=1``, ``LaneIds=16``
     - ``691f675``
     - 14,540
     - 19,451
     - 2
     - 2,735.5
     - 22.5 %
     - 518.0
     - 843.9
     - 70.5
     - 27.2
     - 0
     - 77,215
     - 16 of the 64 vector IDs, with the metadata macros and ports of the
       full lane.
   * - ``dacl_cmd_queue``
     - ``CmdQueueWords=16``
     - ``a060421``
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
itself can be laid out at 2 chunks.

The sizes measured by ``make synth-unit`` for the choice of each reduced
value are given in the following table. The lane was measured at
``LaneTiles=1``.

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

A record select, an interval encoder or the OR of the Hamming mismatches
of the port range over 11 boundaries is 4 levels deep where 127 need 7, and
the selection of the TCAM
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
of the 49,877 cells of the lane at 64 IDs, and nearly all of it is
repeated per ID (``doc/timing.rst``, section 4.2). The sub-units
``dacl_update_lane_meta`` and ``dacl_update_lane_vector`` are also laid
out whole, at ``LaneTiles=1``, the value of every lane of the 3-tile top.

6 Units Without a Layout of Their Own
=====================================

The units in the following table have no layout of their own. Their cell
and flop counts were measured at commit ``3686a5f``, by ``make
synth-unit`` at 3 tiles and 16 TCAM entries with every sub-unit as a black
box for the engine, and by the first Yosys step of ``make synth`` for the
top-level glue at 3 tiles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Status
   * - ``dacl_update_engine``
     - Its own logic, outside its 49 sub-unit instances (39 lanes and 10
       other units), is 4,093 cells and no flop, the selects between the
       sub-units. Each of the 10 other units is laid out whole (section 4).
       The lane is laid out at 16 IDs and as its two sub-units (section 5).
       The stock flow cannot lay out a unit with black-box instances. Its
       netlist reader rejects the parameter lists that the black boxes
       keep, and linking fails on an instance with no LEF (ORD-2013), so
       the flow stops in its synthesis step. An abstract (LEF and Liberty)
       of every sub-unit, taken from its own layout, is needed first, and
       the lane at 64 IDs has none.
   * - ``dacl_top``
     - The glue outside its units is 6 cells and no flop at 3 tiles. The
       full block has not been laid out at any size, for the reason above,
       and at one tile and 16 TCAM entries it has 1,314,003 cells
       (``doc/timing.rst``, section 6.4).
