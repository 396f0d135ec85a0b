.. ===========================================================================
.. timing.rst : synthesis size and slow-corner setup timing
.. ===========================================================================

===============================
Driffield-ACL Synthesis Timing
===============================

1 Flow
======

Each unit is synthesized flat by Yosys (``syn/synth.tcl``) and timed by
OpenROAD (``syn/sta.tcl``) against the ASAP7 RVT cells at the slow corner
(SS NLDM Liberty, 0.63 V). The clock target is 450 MHz. The RAM wrappers are
built with ``DACL_ASAP7_MACROS`` defined, so every array over 4,096 bits
maps to ``fakeram7`` or ``fakeregfile`` macros, which are read as black
boxes from their Liberty views and timed with their own clock-to-output and
setup arcs.

The synthesis steps are listed in the following table.

.. list-table::
   :header-rows: 1

   * - Step
     - Setting
   * - Front end
     - ``read_slang`` on ``rtl/dacl.f``, ``SYNTHESIS`` defined, assertions
       ignored
   * - Generic synthesis
     - ``synth -flatten -noabc``, flops named after their registers
   * - Flop mapping
     - ``dfflibmap`` on the RVT SS Liberty files
   * - Logic mapping
     - ``abc`` with the layout flow's speed script, delay target of one
       clock period
   * - Excluded cells
     - ``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*`` (as in the layout flow)

The timing constraints are given in the following table. The clock and the
maximum port delays are those of the layout flow, and the input driver and
output load are added for the unit runs. The layout flow also counts the
inputs of some units from a clock sink inside the unit and sets a minimum
input delay for hold (``doc/layout.rst``, section 2), which this method
does not.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clock`` on ``clk``
     - 2,222 ps, ideal, no uncertainty
   * - Input delay, every data input
     - 555.5 ps (25 % of the period)
   * - Output delay, every output
     - 555.5 ps (25 % of the period)
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 3.898 fF
   * - ``rst_n`` and the asynchronous set and reset pins of every flop
     - False path
   * - Wires
     - Ideal (no parasitics before placement)

Synthesis leaves some nets unbuffered, for example a write-mask bit of the
counter memory that drives 2,225 macro pins, and their slew would dominate
every report. ``sta.tcl`` therefore records the slack as synthesized and
then runs ``repair_design -pre_placement``, which builds fanout trees as the
layout flow will. The slack after that step is the figure reported here.
Wires are still ideal at this point, so the figures are optimistic by the
wire delay that placement adds, and the layout flow remains the sign-off.
``sta.tcl`` exits with an error when the worst setup slack is negative.

2 Timing the Design as One
==========================

``make synth`` builds the full design (12 tiles, 64 TCAM entries). It first
reads ``dacl_top`` with every unit as a black box, which gives the glue
netlist of the top level and, for each unit, the parameter values of its
instances. Each unit is then synthesized once with those values by
``synth-unit`` and timed alone with its ports as the boundary, so one tile
netlist serves all twelve tile instances and one resolver slice all twelve
slices.

After its fanout buffering, every unit run writes a Liberty timing model of
itself with ``write_timing_model`` and a LEF abstract of the model
(``syn/model_lef.py``), which OpenROAD needs to place the model as an
instance. The model of a unit holds these arcs, measured on the buffered
netlist:

* a setup and a hold check from ``clk`` at every input that reaches a flop
  or a macro,
* a clock-to-output arc at every output that a flop or macro drives, as a
  table over the output load,
* a combinational arc from every input to every output it reaches,
* the input pin capacitance of the buffered unit.

The glue is then timed with the models of all units in place of their
netlists, under the same clock and port constraints, so every path from a
flop in one unit to a flop in another, through the glue, is timed against
the clock. Paths inside a unit are timed by the unit run itself. The update
engine is built the same way one level down. Its 39 lanes are black boxes
during its synthesis and its timing run reads the lane model, so the paths
between the lanes and the engine are timed in the engine run, and the
engine model carries the lane boundary to the top.

The method leaves out the items of the following list. The unit layouts
add wire parasitics, a propagated clock and hold checks inside each unit,
with every input held for no more than the clock-to-output delay of the
fastest flip-flop (``doc/layout.rst``, section 2). They do not cover the
clock skew between units or a driving slew other than that of ``BUFx2``,
and the inputs of most units are counted from the ideal clock edge rather
than from the clock of the driving flop.

* The setup margin of a model input is a single value, measured with the
  slew of the ``BUFx2`` driver of the unit run. A slower driving slew in the
  joined design is not reflected inside the unit.
* The clock is ideal in both runs, so no clock skew between units is
  modelled.
* Hold checks are written to the models but not reported, and wires are
  ideal as in the unit runs.
* The reset network is not timed (section 1).

3 Results
=========

3.1 Units
---------

The figures of sections 3 and 5 come from one run of ``make synth
SYNTH_JOBS=2`` on the sources of commit ``aaeed65``, unless another run is
named. Its ``synth-full-UNIT`` steps (``synth-full-`` followed by the unit
name) build each unit with the parameters of the 12-tile top level, and the
engine step builds the lane inside the engine with ``LaneTiles=4``. The RTL
of most units has changed since that commit, and ``make synth`` has not
been run on the current sources.

Each unit is timed alone with its own ports as the boundary, so a path from
an input port to an output port has half the period. The worst paths of
nine units are given in the following table. Those of the lane were
recorded in an earlier run of ``make synth-full-dacl_update_engine``, on the
sources of commit ``49338a7``, and not in the run of ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path
     - Worst internal path
   * - ``dacl_update_lane``
     - ``engine_lane_shadow_bank`` (input) to ``count_q``, 37 levels
     - ``pair_id_q`` to the group leads of the next-pair search, 40 levels
   * - ``dacl_update_engine``
     - ``epoch_unit_shadow_bank`` (input) to the lane input
       ``engine_lane_shadow_bank``, no logic level
     - ``target_tile`` of a lane position to the lane input
       ``engine_lane_adjust_inc``, 25 levels
   * - ``dacl_prio_slice``
     - ``tile_slice_bank_p11`` (input) to ``rebuild_dropped_q`` of the slot
       records, 21 levels
     - ``borrow_p12`` to ``level2_p13``, 34 levels
   * - ``dacl_tile``
     - ``repair_state_q`` of chunk table 0 to ``scrub_double_q`` of the
       report, 42 levels
     - The same path
   * - ``dacl_prio_merge``
     - ``slice_merge_rd_word[144]`` (input) to ``resolve_engine_record_rsp``
       (output), 16 levels
     - ``read_slot_q`` to ``resolve_regs_err``, 27 levels
   * - ``dacl_action_format``
     - ``pipe_en`` (input) to ``action_regs_inject_done`` (output), 7 levels
     - ``default_q`` to ``default_q``, 22 levels
   * - ``dacl_ingress``
     - ``regs_ingress_scrub_guard[10]`` (input) to ``s_axis_hdr_tready``
       (output), 9 levels
     - ``guard_count_q`` to ``ingress_extract_beat_p0``, 14 levels
   * - ``dacl_scrubber``
     - ``regs_scrub_interval[0]`` (input) to a walk wait counter, 21 levels
     - ``request_q`` of the tile walk to its wait counter, 24 levels
   * - ``dacl_epoch_ctrl``
     - ``ingress_epoch_flip_done`` (input) to ``epoch_engine_commit_done``
       (output), 2 levels
     - ``epoch_engine_commit_epoch`` to itself, 8 levels

The scrubber sums the corrected counts of the tiles into
``scrub_regs_corrected`` in groups of four and then the groups, each in a
cycle of its own, because the sum in one cycle took 54 levels.

Inside the engine, the vector take runs from the request of one lane
through the tile port and the take decision to ``tile_lane_vec_take`` of
another lane, with 791.7 ps of slack in 18 levels, measured by ``make
synth-unit`` on the same sources.

The counters read their RAM at p21 and decode and add at p22, which the
row of ``dacl_counters`` above, taken at ``aaeed65``, does not show.
``make synth-unit`` at 12 tiles and 64 TCAM entries on the release sources
gives 305.9 ps of worst slack, from the RAM row select through the decoder
and the adder to ``write_data_p23`` in 46 levels.

The port range checks the Hamming bits of every record on its list port
before the engine acts on the list, which the row of ``dacl_port_range``
in section 3.3, taken at ``aaeed65``, does not show. ``make synth-unit
UNIT=dacl_port_range PARAMS=ListBoundaries=127``, at the size of the
12-tile top level, on the sources of commit ``24cafff`` gives the results
of the following table.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - Worst slack
     - 221.1 ps, from the field of the engine request
       (``engine_range_req[32]``) through the select of the shadow list to
       ``check_check_q`` of the repair read, 40 levels
   * - Worst internal slack
     - 654.8 ps, from ``hold_valid_q`` on the same path, 41 levels
   * - Size as synthesized
     - 205,066 cells, 28,858 um\ :sup:`2` after fanout buffering

3.2 Worst Paths of the Whole Design
-----------------------------------

The run of section 3.1 synthesized every unit and timed the glue of
``dacl_top`` with the timing model of every unit. On those sources the
whole design meets the clock before placement. The worst slack is 340.4 ps
with no negative slack, on the chunk-table write address from the update
engine to tile 8 (``engine_tile_chunk_req``), with no logic level in the
glue. The ten worst paths all end at the chunk-table requests of tiles 8,
10 and 11, between 340.4 and 350.4 ps.

3.3 Totals
----------

The figures of every unit from that run are given in the following table.
Cells, flops, macros and area are per instance. Cells and flops are counted
as synthesized, before fanout buffering, and the macros are the
``fakeram7`` and ``fakeregfile`` instances. The slack is the worst setup
slack after fanout buffering, and the internal slack that of the worst path
which starts and ends inside the unit. The engine's own figures exclude its
39 lanes, which are timed through their model and have a row of their own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Flops
     - Macros
     - Slack (ps)
     - Internal slack (ps)
     - Area (um\ :sup:`2`)
   * - ``dacl_reset_sync``
     - 1
     - 5
     - 2
     - 0
     - 1,553.3
     - 2,092.8
     - 0.9
   * - ``dacl_ingress``
     - 1
     - 4,173
     - 1,252
     - 0
     - 675.3
     - 1,572.1
     - 712.3
   * - ``dacl_key_extract``
     - 1
     - 12,328
     - 2,545
     - 0
     - 799.9
     - 1,363.1
     - 1,854.3
   * - ``dacl_port_range``
     - 1
     - 206,820
     - 13,813
     - 0
     - 254.5
     - 725.8
     - 25,144.2
   * - ``dacl_tile``
     - 12
     - 139,306
     - 14,973
     - 52
     - 326.6
     - 326.6
     - 46,002.6
   * - ``dacl_tcam``
     - 1
     - 342,989
     - 45,484
     - 0
     - 808.8
     - 1,115.7
     - 48,703.1
   * - ``dacl_prio_slice``
     - 12
     - 117,103
     - 12,353
     - 3
     - 809.0
     - 874.9
     - 15,535.9
   * - ``dacl_prio_merge``
     - 1
     - 8,288
     - 477
     - 0
     - 401.2
     - 918.6
     - 906.5
   * - ``dacl_action_format``
     - 1
     - 5,324
     - 594
     - 4
     - 836.3
     - 1,181.7
     - 14,115.6
   * - ``dacl_counters``
     - 1
     - 17,565
     - 1,352
     - 75
     - 931.8
     - 963.8
     - 22,630.6
   * - ``dacl_regs``
     - 1
     - 11,793
     - 1,795
     - 0
     - 849.4
     - 849.4
     - 1,607.1
   * - ``dacl_cmd_queue``
     - 1
     - 40,845
     - 4,355
     - 23
     - 817.9
     - 1,005.6
     - 10,691.8
   * - ``dacl_update_engine``, without its lanes
     - 1
     - 90,021
     - 10,300
     - 0
     - 315.3
     - 432.2
     - 11,151.0
   * - ``dacl_update_lane``
     - 39
     - 49,775
     - 4,906
     - 2
     - 368.2
     - 582.9
     - 6,749.9
   * - ``dacl_epoch_ctrl``
     - 1
     - 144
     - 27
     - 0
     - 1,024.5
     - 1,726.9
     - 21.1
   * - ``dacl_scrubber``
     - 1
     - 2,926
     - 295
     - 0
     - 835.8
     - 1,350.1
     - 389.2

The whole design, with the top-level glue, comes to 5,761,362 cells,
601,537 flops and 840 macros, 1,139,636.1 um\ :sup:`2` as synthesized.
The twelve tiles hold 1,671,672 cells, the twelve resolver slices
1,405,236, and the engine with its lanes 2,031,246, of which the lanes are
1,941,225. The area of a macro counts only in the unit that instances it.

4 Update Lane
=============

4.1 Next-Pair Search
--------------------

The lane picks the next pair to resolve as the pending ID with the lowest
first shadow entry (purge) or the lowest ID (insert) by a tree of pairwise
compares over the 64 IDs, six levels deep with an 8-bit compare at each.
Computed in one cycle from the pair state (``vec_state_q`` to
``next_id_q``) the tree left 28.5 ps of slack in 56 levels, so it is split
after its third level into eight registered group leads, and the last three
levels write ``next_id_q`` one cycle later. The signature fetch and the
signature compares of the next pair are one stage, so the look-ahead is
ready three cycles after the pending set changes. A pair started from the
pick state restarts the look-ahead age, because it changes the pending set.
A vector response comes three cycles after its request at the earliest,
when the look-ahead is ready again. The landing times of the engine cases
with this search are given in ``doc/known_issues.rst``, section 2.

The lane's metadata error reports (``lane_engine_corrected`` and
``lane_engine_uncorrectable``) leave the lane registered, because they come
from the SECDED decode of the metadata RAM about 940 ps after the clock and
the engine sums them over the 39 lanes before its error report output.

4.2 Size
--------

The 39 lanes hold about 96 % of the cells of the engine with its lanes
(section 3.3). ``make synth-sources UNIT=dacl_update_lane NAME=lane
PARAMS=LaneTiles=4`` attributes the generic cells of one lane, before
logic mapping, to their source lines. In a run on the sources of commit
``49338a7`` its 48,317 generic cells, 4,906 of them flops, fell into the
groups in the following table.

.. list-table::
   :header-rows: 1

   * - Group
     - Generic cells
     - Share
   * - Reference counts of both banks, their update by up to three
       increments and three decrements a cycle, load and non-zero flags
     - 9,998
     - 20.7 %
   * - First shadow value of each ID, the purge-order search and the
       partial-purge bound (``upto_pair``)
     - 11,236
     - 23.3 %
   * - Signatures and the compare of every signature with the next pair's
     - 5,183
     - 10.7 %
   * - Remap tables, allocation and touched flags
     - 3,008
     - 6.2 %
   * - Metadata RAM wrapper, SECDED and write-back selection
     - 4,316
     - 8.9 %
   * - Walk, deferral and stay flags, vector sequence, ID pickers and
       cells without a source line
     - 14,576
     - 30.2 %

Almost all of this is repeated once per vector ID, because the lane
decides one vector operation per maintenance slot and needs, in the cycle
of each response, the free pool, the vacant IDs, the pending pairs and the
signature matches of all 64 IDs. The ASAP7 library has no flop with an
enable, so every one of its flops also carries a multiplexer.

The count update adds one three-bit difference per ID instead of an
increment and a decrement, and the non-zero flag of each count is formed
once and shared by the reference and vacant masks. One first-value compare
per walked entry, in place of one per ID, would put a 64-way selection of
first values behind ``engine_lane_shadow_bank``, which left 45.5 ps of
slack into every ``first_value_q`` (``make synth-unit``), so the lane keeps
one compare per ID.

The rest stays in flops for the following reasons.

* The counts change in the cycle of every rewrite, for up to six IDs at
  once, and the free and vacant masks read all 128 counts every cycle. The
  metadata RAM has one read and one write port and holds the counts only
  between commands.
* The signature compare of the next pair reads all 64 signatures at once,
  so that the matches are ready within the look-ahead.
* The first values are compared against the current pair's in the greedy
  fill pass for every ID, and order the purge search.

Moving the working set into the lane RAM would turn each of these
all-ID decisions into a sequence of RAM reads, so a lane decision would take
many cycles instead of one. The worst landing of the engine cases is
already close to its limit (``doc/known_issues.rst``, section 2), so that
was not tried.

5 Run Time and Memory
=====================

The run of section 3.1, on a clone of commit ``aaeed65``, finished every
unit and the joined timing in 28:42 of wall time with a peak resident
memory of 2.07 GB (``/usr/bin/time -v``), at a reduced priority on the
8-core machine while simulations and two layout runs used it, and exited
with status 0.

6 Gate-Level Check
==================

``make gate`` simulates the synthesized netlist of the smallest top level,
``NumTiles=1`` and ``TcamEntries=16`` (``GATE_PARAMS``), in Icarus Verilog
13. It runs ``make synth`` with ``FULL_PARAMS`` set to that configuration,
joins the glue and unit netlists with ``syn/gate_netlist.py``, and then
runs a reset check from X and the five-rule test on the joined netlist.
The target fails when either simulation fails, and also when a unit has
left no netlist. The timing result of ``make synth`` is printed but does
not fail ``make gate``, because ``make synth`` is the timing check.

6.1 Configuration
-----------------

Every unit of this netlist is the same module as at full size, synthesized
by the same script. Only the instance counts and the widths that follow
``NumTiles`` and ``TcamEntries`` change. The top level has one tile and one
resolver slice in place of twelve, 16 TCAM entries in place of 64, and the
13 update lanes of gang position 0, each serving one tile
(``LaneTiles=1``), in place of 39 lanes serving four tiles each. The port
range encoder, key extractor, ingress, command queue, epoch control and
reset synchronizer have no size parameter. Sixteen entries is the
configuration of ``FiveRuleTest`` in ``make test``, so the netlist runs
that test as it stands. The smallest accepted value, one entry, would save
most of the TCAM cells. The size of the joined netlist, as counted by
``syn/gate_netlist.py``, is given in section 6.4.

6.2 Simulation Netlist
----------------------

``syn/gate_netlist.py`` reads each netlist with Yosys together with the
ASAP7 RVT Liberty files that synthesis mapped to, and inlines every cell as
the logic of its Liberty function. Each unit stays a module, so the 13
lanes share one module. The macros stay instances and are simulated by the
behavioural models in ``rtl/asap7``. A flop becomes a clocked process with
its asynchronous set and reset and no initial value, so every flop and
every macro word starts at X. The script stops when a cell is left without
a function, when a unit instance has no netlist, or when a module is
defined twice. The only cells of the libraries without a function are the
clock gates, which synthesis does not use.

The ASAP7 Verilog cell models were not used, for the following measured
reasons.

* The Icarus compiler needs about 10 KB for each instance of those models
  (145 MB for the 12,328 cells of ``dacl_key_extract`` and 1.38 GB for the
  133,958 cells of ``dacl_tile``), which comes to an estimated 13 GB for
  this netlist. The Liberty form compiles in less, as given in section
  6.4.
* Verilator 5.052 accepts the models, but in a test of the
  ``dacl_reset_sync`` netlist it released the reset one edge after
  ``rst_n`` rose instead of two, so its second flop took the value that
  the first took on the same edge. Icarus gave two edges with the same
  models.

The netlist loses the parameters of ``dacl_top``, which the harness sets.
The script declares them again with the values of the build, and the
simulation stops at time 0 when the harness passes other values. Icarus
cannot parse ``rtl/dacl_pkg.sv``, which the harness imports for its port
widths, so the script also writes a ``dacl_pkg`` holding only those six
widths, read from the ports of the glue netlist.

6.3 Simulations
---------------

The reset check (``dv/gate/dacl_gate_reset_tb.sv``) holds ``rst_n`` low
from time 0 for 16 rising clock edges with the clock running and every
input idle, with the result ``tready`` and both AXI4-Lite response readies
high. It samples the control outputs before every rising edge, from the
second edge of reset to 4,000 cycles after the release, and fails when one
of them is X or Z. The control outputs are ``s_axis_hdr_tready``,
``m_axis_res_tvalid``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid`` and ``irq``. The
header ``tready`` must rise within 3,302 cycles of the release (the 3,300
cycles of initialization and the two-edge reset release). After the window
the check reads ``STATUS`` over AXI4-Lite, samples the control outputs in
every cycle of the read, and requires ``INIT_BUSY`` to be clear. It ends
with ``$fatal`` on any failure and prints a line starting ``PASS gate reset
check`` otherwise, which the target requires.

The top-level test is ``FiveRuleTest`` of ``dv/top/top_tests.py``, run by
``dv/gate/test_gate_top.py`` through cocotb on Icarus with the harness
``dv/top/dacl_top_harness.sv``. The test, its model and the harness are
those of ``make test``, unchanged. Its expected results are the worked
winners of ``dv/env/five_rule.py`` and the scoreboard's model.

6.4 Results
-----------

The steps of ``make gate`` were run one at a time on the sources of commit
``dad38a4`` with the same commands as the target: ``make synth
BUILD_DIR=build/gate FULL_PARAMS="NumTiles=1 TcamEntries=16"
SYNTH_JOBS=2``, then
``syn/gate_netlist.py``, the compile and simulation of ``make gate-reset``,
and ``make gate-top``. The reset check and the five-rule test were compiled
at the same time, while no other job but that second compile used the
machine for most of the time. ``make gate`` itself has not been run from
start to end. The results are given in the following table, with the peak
resident memory from ``/usr/bin/time -v`` where no other source is named.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
     - Result
   * - ``make synth`` at the gate configuration
     - 18:08
     - 1.30 GB
     - Passed, worst slack of the joined timing 908.4 ps
   * - ``syn/gate_netlist.py``, two Yosys jobs
     - 1:36
     - 2.73 GB
     - 1,314,003 cells, 133,152 of them flops, and 119 macros joined and
       mapped
   * - Icarus compile of the reset check (``make gate-reset``)
     - 27:31
     - About 9.2 GB (seen by ``ps``)
     - Compiled
   * - Reset check simulation (``make gate-reset``)
     - 5:45
     - 3.36 GB
     - Passed. Every control output known in every cycle checked,
       header ``tready`` high 275 cycles after the release, ``STATUS``
       read as 0
   * - Five-rule test with its Icarus compile (``make gate-top``)
     - Not given
     - About 9.2 GB in the compile (seen by ``ps``), not given for the
       simulation
     - Passed (``doc/known_issues.rst``, section 3)

The wall time and the simulation memory of the five-rule test on these
sources are not given. The Icarus compile exceeds the 8 GB that one step
on the shared machine may use, and takes longer than either simulation.
``make gate-top`` compiles the netlist again for its own top level, so
``make gate`` runs the two compiles one after the other.

7 Not Measured
==============

Every unit and the whole design were synthesized and timed before
placement, on the sources of commit ``aaeed65``, and not on the current
sources. Only the counters and the port range were timed alone again on
later sources (section 3.1). The gate-level check (section 6) was run on
the sources of commit ``dad38a4`` at one tile and 16 TCAM entries only, and
never on the netlist of the full size.
