# ============================================================================
# constraint.sdc : 450 MHz clock and port delays, ASAP7 in ps
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

set clk_name         core_clock
set clk_port_name    clk
set clk_period       2222

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# ============================================================================
# Launch of the inputs
# ============================================================================

# The driving flops of a unit's inputs are clocked through the same tree as
# its own flops. A unit with a reference sink in config.mk therefore counts
# its input delays from the propagated clock at that pin, to keep hold
# repair from buffering every input by the whole insertion latency. Before
# clock tree synthesis the sink sees the ideal edge.
#
# Any other unit takes its inputs from a virtual clock. Its latency is set
# as a source latency, because clock tree synthesis marks every clock
# propagated, and a propagated clock without pins drops its network latency.
set port_clk_name        core_clock_ports
set port_clk_latency_min $::env(DACL_PORT_LATENCY_MIN)
set port_clk_latency_max $::env(DACL_PORT_LATENCY_MAX)
set reference_name       $::env(DACL_PORT_REFERENCE_PIN)
set reference_allowance  $::env(DACL_PORT_REFERENCE_ALLOWANCE)

# ============================================================================
# Port delays
# ============================================================================

# A driving unit is laid out with a minimum output delay of 0, so it holds
# its outputs only for the clock-to-output delay of its fastest flip-flop at
# BC. The minimum input delay is that figure and credits no more hold.
set input_delay_max  [expr {$clk_period * 0.25}]
set input_delay_min  $::env(DACL_INPUT_DELAY_MIN)
set output_delay_max [expr {$clk_period * 0.25}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

if {$reference_name ne ""} {
  set reference_pin [get_pins $reference_name]
  if {[llength $reference_pin] != 1} {
    error "reference sink $reference_name matches [llength $reference_pin] pins"
  }
  set input_delay_min_reference [expr {$input_delay_min - $reference_allowance}]

  set_input_delay -max $input_delay_max -clock $clk_name \
    -reference_pin $reference_pin $data_inputs
  set_input_delay -min $input_delay_min_reference -clock $clk_name \
    -reference_pin $reference_pin -add_delay $data_inputs
} else {
  create_clock -name $port_clk_name -period $clk_period
  set_clock_latency -source -min $port_clk_latency_min [get_clocks $port_clk_name]
  set_clock_latency -source -max $port_clk_latency_max [get_clocks $port_clk_name]

  set_input_delay -max $input_delay_max -clock $port_clk_name $data_inputs
  set_input_delay -min $input_delay_min -clock $port_clk_name $data_inputs
}

# Outputs stay on the ideal edge of core_clock. On a delayed clock their
# setup budget would grow by the latency.
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

# ============================================================================
# Port drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.898 [all_outputs]
