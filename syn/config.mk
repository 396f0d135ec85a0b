# ============================================================================
# config.mk : ORFS flow settings for one ASAP7 unit layout
# ============================================================================

DACL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ============================================================================
# Unit
# ============================================================================

# The unit, its parameter overrides and the source tree come from make
# pnr-unit.
DACL_UNIT   ?= dacl_top
DACL_PARAMS ?=
DACL_RTL    ?= $(DACL_ROOT)

export PLATFORM           = asap7
export DESIGN_NAME        = $(DACL_UNIT)
export DESIGN_NICKNAME    = dacl

export VERILOG_FILES      = $(addprefix $(DACL_RTL)/,$(filter %.sv,$(shell cat $(DACL_RTL)/rtl/dacl.f)))
export VERILOG_TOP_PARAMS = $(subst =, ,$(DACL_PARAMS))
export VERILOG_DEFINES    = -D DACL_ASAP7_MACROS
export SDC_FILE           = $(DACL_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# ============================================================================
# Port delays
# ============================================================================

# Minimum input delay in ps, the fastest flip-flop clock-to-output at BC
export DACL_INPUT_DELAY_MIN = 32

# ============================================================================
# Port clock latency
# ============================================================================

# Reference sink of the input delays and its allowance in ps. A "?" stands
# for the "$" of a flop name, which make and the shell would expand. The
# command queue takes 30 ps, because its earliest sink at WC leads the
# reference sink by 21.46 ps (218.00 ps against 239.46 ps).
DACL_PORT_REFERENCE_dacl_cmd_queue        = g_queue[0].u_ram.g_macros.hold_q[488]?_DFF_P_/CLK 30
DACL_PORT_REFERENCE_dacl_update_tile_port = u_rebuild.rebuild_lane_count[270]?_DFFE_PN0P_/CLK 20
DACL_PORT_REFERENCE_dacl_ingress          = ingress_extract_beat_p0[240]?_DFFE_PP_/CLK 20
DACL_PORT_REFERENCE_dacl_update_tcam_cmd  = bank_bits_q[0]?_DFFE_PN0P_/CLK 20
DACL_PORT_REFERENCE_dacl_tile             = g_chunk[0].u_chunk_table.u_lookup_copy.g_macros.g_group[1].g_used.g_row[0].g_col[0].g_128x64.u_macro/rclk 20
DACL_PORT_REFERENCE_dacl_key_extract      = l3_p3[0]?_DFFE_PN0P_/CLK 20
DACL_PORT_REFERENCE_dacl_action_format    = g_column[1].u_ram.g_macros.g_group[1].g_used.g_row[0].g_col[0].g_2048x39.u_macro/clk 20
DACL_PORT_REFERENCE_dacl_update_cmd       = cmd_range_req[37]?_DFF_PN0_/CLK 20
DACL_PORT_REFERENCE_dacl_update_table_seq = engine_write_q[1286]?_DFF_PN0_/CLK 20
DACL_PORT_REFERENCE_dacl_tcam             = content_q[326]?_DFFE_PN0P_/CLK 20

DACL_PORT_REFERENCE       = $(DACL_PORT_REFERENCE_$(DACL_UNIT))

export DACL_PORT_REFERENCE_PIN       = $(word 1,$(DACL_PORT_REFERENCE))
export DACL_PORT_REFERENCE_ALLOWANCE = $(or $(word 2,$(DACL_PORT_REFERENCE)),0)

# Latency in ps of the virtual clock of a unit without a reference sink, as
# minimum and maximum. No unit has an entry, so these units are timed from
# the ideal edge.

DACL_PORT_LATENCY         = $(or $(DACL_PORT_LATENCY_$(DACL_UNIT)),0 0)

export DACL_PORT_LATENCY_MIN = $(word 1,$(DACL_PORT_LATENCY))
export DACL_PORT_LATENCY_MAX = $(word 2,$(DACL_PORT_LATENCY))

# ============================================================================
# Macros
# ============================================================================

# Every shape the RAM wrappers can select, whether or not this build uses it
DACL_MACROS = fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
              fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
              fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS    = $(foreach macro,$(DACL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(DACL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY    = fake.*

# Halo of every macro in um, as width and height. The macro placer keeps the
# halos of two macros apart, and the platform cuts the rows 2 um around each
# macro, so at 2 um a channel between macros holds no row or a sliver of
# rows. The counters place 21 macros in two rows, and detailed placement
# cannot move a buffer that the design repair puts among their drivers out
# of a sliver narrower than the buffer. Their 4 um halo leaves at least
# 4 um of rows in every channel between two macros.
DACL_MACRO_HALO                    = 2 2
DACL_MACRO_HALO_dacl_counters      = 4 4

export MACRO_PLACE_HALO   = $(or $(DACL_MACRO_HALO_$(DACL_UNIT)),$(DACL_MACRO_HALO))

# ============================================================================
# Corners
# ============================================================================

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE    :=

# ============================================================================
# Floorplan
# ============================================================================

# The low utilization leaves room for the 2048x39 macro of the action
# formatter, which is 166.6 um tall.
DACL_UTILIZATION          = 20

# Units with more pins than the edge of a 20 % core has positions for
#   unit                         pins    positions at 20 %
#   dacl_update_bound_cmd        2,542   2,540
#   dacl_update_vector_cmd       2,414   1,632
#   dacl_update_rebuild          7,686   7,256
DACL_UTILIZATION_dacl_update_bound_cmd  = 18
DACL_UTILIZATION_dacl_update_vector_cmd = 6
DACL_UTILIZATION_dacl_update_rebuild    = 10

export CORE_UTILIZATION   = $(or $(DACL_UTILIZATION_$(DACL_UNIT)),$(DACL_UTILIZATION))
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.55

# Pins may sit on every track instead of every second one, because the
# header ports of the pipeline units hold more pins than a core sized by
# cell area has positions for at two tracks.
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# The clock pin is placed first, on a layer of its own (syn/pnr_clock_pin.tcl)
export PRE_IO_PLACEMENT_TCL = $(DACL_ROOT)/syn/pnr_clock_pin.tcl

# ============================================================================
# Timing repair
# ============================================================================

# Hold repair aims 20 ps above zero, because the extracted layout moves hold
# slack by a few ps against the estimate that the repair sees.
export HOLD_SLACK_MARGIN  = 20

# ============================================================================
# Reports
# ============================================================================

export POST_FINAL_REPORT_TCL = $(DACL_ROOT)/syn/pnr_corners.tcl
