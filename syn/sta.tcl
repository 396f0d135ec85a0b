# ============================================================================
# sta.tcl : slow-corner setup timing and unit timing models
# ============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set top          [env_or STA_TOP     dacl_top]
set netlist      $::env(STA_NETLIST)
set clock_period [env_or STA_PERIOD  2222]
set path_count   [env_or STA_PATHS   3]
set models       [env_or STA_MODELS  ""]
set model_out    [env_or STA_MODEL   ""]

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir      $platform_dir/lib/NLDM

# ============================================================================
# Libraries and netlist
# ============================================================================

set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macro_names {
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256
  fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}

read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macro_names {
  read_lef $platform_dir/lef/$macro.lef
}
foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}
foreach macro $macro_names {
  read_liberty $lib_dir/$macro.lib
}
foreach model $models {
  read_lef [file rootname $model].lef
  read_liberty $model
}
foreach file $netlist {
  read_verilog $file
}
link_design $top

# ============================================================================
# Constraints
# ============================================================================

set port_delay [expr {$clock_period * 0.25}]

create_clock -name core_clock -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay  $port_delay -clock core_clock $data_inputs
set_output_delay $port_delay -clock core_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $data_inputs
set_load 3.898 [all_outputs]

# Only data pins are timed before placement. Reset recovery is checked in the
# layout flow, once the reset tree has been built.
set_false_path -from [get_ports rst_n]
set reset_pins [get_pins -quiet -hierarchical -filter "direction == input" {*/RESETN */SETN}]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

# ============================================================================
# Fanout buffering
# ============================================================================

# Synthesis leaves nets such as a write mask driving thousands of macro pins
# unbuffered, and their slew would swamp every report. Buffer trees are
# built here as the layout flow would, with wires still taken as ideal.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
source $platform_dir/setRC.tcl

puts "\nbefore fanout buffering"
report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1
repair_design -pre_placement

# ============================================================================
# Worst paths
# ============================================================================

report_checks -path_delay max -group_path_count $path_count \
  -fields {fanout slew capacitance} -digits 1

# ============================================================================
# Summary
# ============================================================================

# One line per path: slack, cell levels between launch and capture, points
proc summarize_paths {title path_ends} {
  puts "\n$title"
  puts [format "%-4s %10s %7s %7s  %s" rank slack_ps levels buffers path]
  set rank 0
  foreach path_end $path_ends {
    incr rank
    set drivers {}
    set buffers 0
    foreach pin [[$path_end path] pins] {
      if {[$pin is_driver] && [get_full_name $pin] ne "clk"} {
        lappend drivers $pin
        if {![$pin is_top_level_port] &&
            [string match {BUF*} [get_name [[$pin instance] liberty_cell]]]} {
          incr buffers
        }
      }
    }

    # Pins run from the endpoint back, and the launching flop, macro or
    # input port is not a logic level
    set launch [lindex $drivers end]
    set levels [expr {max(0, [llength $drivers] - 1)}]
    if {[$launch is_top_level_port]} {
      set start [get_full_name $launch]
    } else {
      set start [get_full_name [$launch instance]]
    }
    set end   [get_full_name [$path_end pin]]
    set slack [expr {[$path_end slack] * 1e12}]
    puts [format "%-4d %10.1f %7d %7d  %s -> %s" $rank $slack $levels $buffers \
            $start $end]
  }
}

summarize_paths "worst setup paths" \
  [find_timing_paths -path_delay max -group_path_count $path_count -sort_by_slack]
# A unit without flops has no internal path, and the query fails on it
if {[llength [all_registers]] > 0} {
  summarize_paths "worst internal setup paths" \
    [find_timing_paths -path_delay max -group_path_count $path_count -sort_by_slack \
       -from [all_registers -clock_pins] -to [all_registers -data_pins]]
} else {
  puts "worst internal setup paths: none, the unit holds no flop"
}

# Paths that leave one unit and enter another, through the glue
if {$models ne ""} {
  set unit_cells {}
  foreach model $models {
    set unit_cells [concat $unit_cells \
      [get_cells -quiet -hierarchical -filter "ref_name == [file rootname [file tail $model]]"]]
  }
  set unit_clocks [get_pins -quiet -of_objects $unit_cells -filter "name == clk"]
  set unit_inputs [get_pins -quiet -of_objects $unit_cells \
                     -filter "direction == input && name != clk && name != rst_n"]
  summarize_paths "worst setup paths between units" \
    [find_timing_paths -path_delay max -group_path_count $path_count -sort_by_slack \
       -from $unit_clocks -to $unit_inputs]
}

puts "\nafter fanout buffering"
report_worst_slack -max -digits 1
report_wns -digits 1
report_tns -digits 1
report_design_area

# ============================================================================
# Timing model
# ============================================================================

# Boundary arcs of the buffered unit, for timing the level above it
if {$model_out ne ""} {
  write_timing_model -library_name ${top}_model -cell_name $top $model_out
}

# A unit that misses the clock fails the run
if {[sta::worst_slack_cmd max] < 0} {
  puts "setup timing not met at $clock_period ps"
  exit 1
}
