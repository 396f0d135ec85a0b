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
# Launch clock of the inputs
# ============================================================================

# In the block every input of a unit comes from a flop of another unit,
# whose clock arrives as late through the tree as that of the capturing
# flops. The inputs are therefore timed from a virtual clock of the same
# period, delayed by the insertion latency of the unit itself. Counted from
# the ideal edge, hold repair at the inputs of the command units reached its
# buffer limit (RSZ-0060).
#
# The minimum latency (hold) is the earliest sink at BC and the maximum
# (setup) the latest sink at WC, both measured after clock tree synthesis of
# the unit and listed per unit in syn/config.mk. Setup at the inputs is thus
# harder than from the ideal edge by the maximum, and pnr_check.py fails a
# run whose minimum exceeds the earliest sink of its own tree.
#
# The latency is a source latency. Clock tree synthesis marks every clock
# propagated, the virtual one included, and a propagated clock without pins
# drops its network latency, so hold repair saw the ideal edge again.
set port_clk_name        core_clock_ports
set port_clk_latency_min $::env(DACL_PORT_LATENCY_MIN)
set port_clk_latency_max $::env(DACL_PORT_LATENCY_MAX)

create_clock -name $port_clk_name -period $clk_period
set_clock_latency -source -min $port_clk_latency_min [get_clocks $port_clk_name]
set_clock_latency -source -max $port_clk_latency_max [get_clocks $port_clk_name]

# ============================================================================
# Port delays
# ============================================================================

set input_delay_max  [expr {$clk_period * 0.25}]
set input_delay_min  [expr {$clk_period * 0.05}]
set output_delay_max [expr {$clk_period * 0.25}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock $port_clk_name $data_inputs
set_input_delay  -min $input_delay_min  -clock $port_clk_name $data_inputs

# Outputs stay on the ideal edge of core_clock. On the delayed clock their
# setup budget would grow by the latency.
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

# ============================================================================
# Port drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.898 [all_outputs]
