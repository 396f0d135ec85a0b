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
(SS NLDM Liberty, 0.63 V). The clock target is 450 MHz, a period of
2,222 ps. The RAM wrappers are built with ``DACL_ASAP7_MACROS`` defined, so
every array over 4,096 bits maps to ``fakeram7`` or ``fakeregfile`` macros,
which are read as black boxes from their Liberty views and timed with their
own clock-to-output and setup arcs.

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
     - ``abc`` with the layout flow's speed script, delay target 2,222 ps
   * - Excluded cells
     - ``*x1p*``, ``*xp*``, ``SDF*``, ``ICG*`` (as in the layout flow)

The timing constraints are given in the following table. The clock and the
maximum port delays are those of the layout flow, and the input driver and
output load are added for the unit runs.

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
   * - ``rst_n``
     - False path
   * - Wires
     - Ideal (no parasitics before placement)

Synthesis leaves some nets unbuffered, for example a write-mask bit of the
counter memory that drives 2,225 macro pins, and their slew would dominate
every report. ``sta.tcl`` therefore records the slack as synthesized and then runs
``repair_design -pre_placement``, which builds fanout trees as the layout
flow will. The slack after that step is the figure reported here. Wires are
still ideal at this point, so the figures are optimistic by the wire delay
that placement adds, and the layout flow remains the sign-off.

``sta.tcl`` exits with an error when the worst setup slack is negative.

``make synth`` builds the full design (12 tiles, 64 TCAM entries) unit by
unit. It first reads ``dacl_top`` with every unit as a black box, which gives
the top-level glue and, for each unit, the parameter values of its
instances. Each unit is then synthesized and timed alone by ``synth-unit``
with those values (four at a time), so the tile is synthesized once for all
twelve instances, and finally the glue and the unit netlists are read
together and timed as one design.

2 Results
=========

The units below were synthesized and timed by one run of ``make synth``,
each alone with its own ports as the timing boundary and the parameters of
its instances in the 12-tile top level. A path from an input port to an
output port therefore has half the period. Cells and flops are counted as
synthesized, before fanout buffering, and macros are the ``fakeram7`` and
``fakeregfile`` instances. Slack is the worst setup slack after fanout
buffering. The figures are given in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
   * - ``dacl_ingress``
     - 4,173
     - 1,252
     - 0
     - 675.3
   * - ``dacl_key_extract``
     - 12,328
     - 2,545
     - 0
     - 799.9
   * - ``dacl_port_range``
     - 152,854
     - 13,277
     - 0
     - 346.7
   * - ``dacl_tile``
     - 134,794
     - 14,373
     - 52
     - 156.3
   * - ``dacl_tcam``
     - 342,475
     - 45,356
     - 0
     - 842.1
   * - ``dacl_action_format``
     - 5,031
     - 631
     - 4
     - 791.1
   * - ``dacl_counters``
     - 17,565
     - 1,352
     - 75
     - 931.8
   * - ``dacl_regs``
     - 11,490
     - 1,738
     - 0
     - 874.8
   * - ``dacl_cmd_queue``
     - 40,845
     - 4,355
     - 23
     - 817.9
   * - ``dacl_epoch_ctrl``
     - 144
     - 27
     - 0
     - 1,024.5
   * - ``dacl_scrubber``
     - 1,140
     - 126
     - 0
     - 1,023.2
   * - ``dacl_reset_sync``
     - 5
     - 2
     - 0
     - 1,553.3

Every unit timed meets 450 MHz before placement. The tile's worst path is
the sum of the per-chunk error counts into the scrub response, which
registering the summed counts would shorten. The port range encoder was
restructured to finish synthesis: lookups compare only the header's bank in
p5 and encode the index from a thermometer code in p6, and boundary edits
are registered and share one list port with the engine compare and the
repair read. Its 152,854 cells hold 11,176 stored bits with their parity
trees, comparators and two-input flop multiplexers, about 11.6 cells per
stored bit, and were judged in line with the job. The TCAM's 342,475 cells
serve 64 entries of 624 content bits with per-bank bits, check bits, parity
flags and a four-stage minimum tree.

The action formatter changed after that run, when its default action lost
its background sweep. ``make synth-unit UNIT=dacl_action_format
PARAMS="NumTiles=12 TcamEntries=64"`` then gave 5,131 cells, 592 flops and a
worst slack of 739.5 ps (``pipe_en`` to ``action_regs_inject_done``, 11
levels), and 1,190.7 ps inside the unit (``default_q`` to ``default_q``, 23
levels). The table keeps the figures of the ``make synth`` run.

3 Worst Paths
=============

The worst path of each unit, and the slack of its worst path that starts
and ends inside the unit, are given in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path
     - Internal worst slack (ps)
   * - ``dacl_ingress``
     - ``regs_ingress_scrub_guard[10]`` (input) to ``s_axis_hdr_tready`` (output), 9 levels
     - 1,572.1
   * - ``dacl_key_extract``
     - ``pipe_en`` (input) to ``extract_regs_nonip`` (output), 9 levels
     - 1,363.1
   * - ``dacl_port_range``
     - ``engine_range_req`` (input) to ``edit_count_check_q``, 33 levels
     - 783.3
   * - ``dacl_tile``
     - Error report register of chunk table 1 to ``scrub_corrected_q``, 46 levels
     - 156.3
   * - ``dacl_tcam``
     - Not printed by the run
     - Not printed
   * - ``dacl_action_format``
     - ``pipe_en`` (input) to ``action_regs_inject_done`` (output), 9 levels
     - 1,218.7
   * - ``dacl_counters``
     - ``pipe_en`` (input) to ``counter_engine_req_take`` (output), 5 levels
     - 963.8
   * - ``dacl_regs``
     - ``scrub_pass_q`` to ``scrub_passes_q[31]``, 29 levels
     - 874.8
   * - ``dacl_cmd_queue``
     - ``regs_unit_inject`` (input) to ``queue_regs_inject_done`` (output), 9 levels
     - 1,005.6
   * - ``dacl_epoch_ctrl``
     - ``ingress_epoch_flip_done`` (input) to ``epoch_engine_commit_done`` (output)
     - 1,726.9
   * - ``dacl_scrubber``
     - ``regs_scrub_interval[0]`` (input) to a walk request register, 13 levels
     - 1,486.6

4 Not Measured
==============

The units in the following table have not been timed as a whole, so they
have not been shown to meet 450 MHz. The lane of the update engine is the
one part of them with a timing result.

.. list-table::
   :header-rows: 1

   * - Unit
     - Status
   * - ``dacl_prio_resolve`` at 12 tiles
     - Not finished. The first runs ran out of memory in the front end and
       the latch pass (17.5 GB under ``make synth-unit``). The slot records,
       their poison flags, the nodes of the minimum tree and the repair pick
       are now generate blocks with one small process each, and each tile
       selects the header's bank on whole vectors before its leaves. Before
       that last change every leaf read its priority through a variable
       index into the records of all tiles, which the front end turns into
       a shift over all 86,016 priority bits, and the memory of the latch
       pass grew by about 1 GB a minute. After it, ``make synth-unit
       UNIT=dacl_prio_resolve`` with the parameters written by ``make
       synth`` stayed below 3.6 GB through generic synthesis, which left
       912,577 generic cells, 148,408 flops and 36 ``fakeregfile_64x64``
       macros. Of the flops, 110,592 are the lookup copy (12 tiles of 512
       records of 18 bits). Two such runs reached logic mapping (ABC), and
       neither had finished it after 14 and more than 50 minutes, so the
       resolver has no mapped cell count and no slack.
   * - ``dacl_update_engine``
     - Synthesized, not timed. ``make synth-unit UNIT=dacl_update_engine
       PARAMS="NumTiles=12 TcamEntries=64"`` with ``SYN_UNITS=dacl_update_lane``,
       which keeps the 39 lanes as black boxes, finishes with 85,146 cells
       and 9,604 flops. Its timing run stops, because the timer needs a
       layout view of the black-box lane. One earlier run, before the
       command sequence was split into units, timed the engine netlist
       together with the lane netlist and was stopped after an hour of
       fanout buffering at 8 GB. The lane itself is timed below.
   * - ``dacl_update_lane``
     - Meets 450 MHz alone. ``make synth-unit UNIT=dacl_update_lane
       NAME=lane PARAMS="LaneTiles=4"`` gives 50,019 cells, 4,806 flops and
       two ``fakeregfile_128x64`` macros, with a worst slack of 28.5 ps on
       ``vec_state_q`` to ``next_id_q`` (56 levels, the next-pair search by
       lowest table entry). The run was made on the lane before its vector
       sequence moved into ``dacl_update_lane_vector``, which moved the
       logic unchanged.
   * - ``dacl_top``, full size (``make synth``)
     - Not timed as a whole, because the resolver netlist is missing and
       the engine has not been timed with its lanes.
