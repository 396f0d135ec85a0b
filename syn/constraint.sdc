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
# Port delays
# ============================================================================

set input_delay_max  [expr {$clk_period * 0.25}]
set input_delay_min  [expr {$clk_period * 0.05}]
set output_delay_max [expr {$clk_period * 0.25}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock $clk_name $data_inputs
set_input_delay  -min $input_delay_min  -clock $clk_name $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

# ============================================================================
# Port drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.898 [all_outputs]
