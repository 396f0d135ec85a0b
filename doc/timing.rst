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

2 Results
=========

Each unit was run alone, with its own ports as the timing boundary. A path
from an input port to an output port therefore has half the period. The
results are given in the following table. Cells and flops are counted as
synthesized, before fanout buffering. Slack is the worst setup slack after
fanout buffering.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
     - TNS (ps)
     - Make target
   * - ``dacl_ingress``
     - None
     - 4,046
     - 1,235
     - 0
     - 804.5
     - 0
     - ``make synth-unit UNIT=dacl_ingress``
   * - ``dacl_key_extract``
     - None
     - 12,262
     - 2,541
     - 0
     - 847.8
     - 0
     - ``make synth-unit UNIT=dacl_key_extract``
   * - ``dacl_port_range``
     - None
     - 152,570
     - 13,277
     - 0
     - 354.8
     - 0
     - ``make synth-unit UNIT=dacl_port_range``
   * - ``dacl_tile``
     - ``TileIndex=0``
     - 106,852
     - 12,752
     - 52
     - 678.8
     - 0
     - ``make synth-unit UNIT=dacl_tile PARAMS=TileIndex=0``
   * - ``dacl_prio_resolve``
     - ``NumTiles=3``
     - 361,071
     - 43,092
     - 0
     - 895.8
     - 0
     - ``make synth-unit UNIT=dacl_prio_resolve PARAMS=NumTiles=3``
   * - ``dacl_tcam``
     - ``TcamEntries=16``
     - 66,312
     - 12,715
     - 0
     - 740.4
     - 0
     - ``make synth-unit UNIT=dacl_tcam PARAMS=TcamEntries=16``
   * - ``dacl_action_format``
     - Defaults (12 tiles, 64 entries)
     - 3,727
     - 538
     - 4
     - 895.1
     - 0
     - ``make synth-unit UNIT=dacl_action_format``
   * - ``dacl_counters``
     - Defaults (12 tiles, 64 entries)
     - 16,038
     - 1,154
     - 75
     - 908.7
     - 0
     - ``make synth-unit UNIT=dacl_counters``

3 Worst Paths
=============

The worst setup path of each unit is given in the following table. Levels
count every cell between the launching flop, macro or port and the
endpoint, buffers included. In every unit of the table the worst path
starts at an input port. The port delays leave half the period (1,111 ps)
for a path from an input to an output and three quarters for a path from
an input to a flop.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Levels
     - Slack (ps)
   * - ``dacl_ingress``
     - ``pipe_en`` (input)
     - ``ingress_epoch_accept`` (output)
     - 9 (5 buffers)
     - 804.5
   * - ``dacl_key_extract``
     - ``pipe_en`` (input)
     - ``extract_regs_trunc`` (output)
     - 8 (6 buffers)
     - 847.8
   * - ``dacl_port_range``
     - ``engine_range_req.valid`` (input)
     - ``check_check_q`` (repair read register)
     - 38 (25 buffers)
     - 354.8
   * - ``dacl_tile``
     - ``engine_tile_vec_req`` (input)
     - ``tile_engine_vec_take`` (output)
     - 13 (7 buffers)
     - 678.8
   * - ``dacl_prio_resolve``
     - ``engine_resolve_record_rd`` (input)
     - ``data`` register of ``g_read_decode[0].u_record_decode``
     - 22 (12 buffers)
     - 895.8
   * - ``dacl_tcam``
     - ``engine_tcam_wr`` (input)
     - ``tcam_regs_inject_done`` (output)
     - 11 (9 buffers)
     - 740.4
   * - ``dacl_action_format``
     - ``pipe_en`` (input)
     - ``action_regs_inject_done`` (output)
     - 6 (3 buffers)
     - 895.1
   * - ``dacl_counters``
     - ``pipe_en`` (input)
     - ``counter_engine_req_take`` (output)
     - 6 (3 buffers)
     - 908.7

The worst path that starts and ends inside each unit, on a flop or a macro,
is given in the following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Levels
     - Slack (ps)
   * - ``dacl_ingress``
     - ``ingress_epoch_flip_seq[18]``
     - ``ingress_epoch_flip_seq[30]``
     - 7 (2 buffers)
     - 1,738.7
   * - ``dacl_key_extract``
     - ``keep_count_p1[17]``
     - ``ext_space_p2[1]``
     - 18 (5 buffers)
     - 1,374.3
   * - ``dacl_port_range``
     - ``edit_valid_q``
     - ``check_check_q``
     - 39 (26 buffers)
     - 790.9
   * - ``dacl_tile``
     - Engine copy macro of chunk table 10
     - ``tile_regs_err[7]``
     - 22 (7 buffers)
     - 1,038.0
   * - ``dacl_prio_resolve``
     - ``g_minimum[0].leaf_bank``
     - ``g_minimum[0].level2_p13[1468]``
     - 31 (18 buffers)
     - 971.6
   * - ``dacl_tcam``
     - ``leaf_p6[34]``
     - ``level2_p7[0]``
     - 24 (9 buffers)
     - 1,199.2
   * - ``dacl_action_format``
     - Action memory macro, column 1
     - ``default_q[45]``
     - 19 (5 buffers)
     - 1,177.6
   * - ``dacl_counters``
     - ``u_ram`` ``read_row_q[1]``
     - ``read_fixed_p22[151]``
     - 30 (16 buffers)
     - 964.6

4 Not Measured
==============

The runs in the following table have no timing result, so none of these
units has been shown to meet 450 MHz. The ``dacl_tcam`` row of section 2
was measured before the TCAM gained its parity checks and repair port.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Status
   * - ``dacl_prio_resolve``
     - ``NumTiles=12``
     - Synthesized to 1,423,769 cells and 171,065 flops in 91 minutes
       (4.8 GB peak). Not timed.
   * - ``dacl_tcam``
     - ``TcamEntries=64``
     - Not run with the parity checks and the repair port of the current
       design
   * - ``dacl_update_engine``, ``dacl_update_lane``
     - Defaults
     - Not run
   * - ``dacl_top``
     - ``NumTiles=3``, ``TcamEntries=16``
     - Not run
   * - ``dacl_top``
     - Full size (``make synth``)
     - Not run

The full-size block holds 12 tiles (106,852 cells each) and the 12-tile
resolver (1,423,769 cells), so it will synthesize to about 3 million cells
before the TCAM, the port range encoder and the update engine are counted.
This is an estimate from the unit runs and was not measured. The resolver
alone took 91 minutes and 4.8 GB, so a flat run of the whole block is
expected to take several hours and more than 8 GB.
