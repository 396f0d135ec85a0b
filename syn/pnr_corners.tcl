# ============================================================================
# pnr_corners.tcl : slack per corner and unrouted nets after extraction
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $report_file w]

# ============================================================================
# Slack per corner
# ============================================================================

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $corner $min_max]
    set violators 0
    foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner \
                        -slack_max 0 -group_path_count 100000 -endpoint_path_count 1] {
      incr violators
    }
    puts $handle [format "slack %-3s %-5s %12.2f ps %8d violating" \
                    $corner $check [expr {$slack * 1e12}] $violators]
  }
}

# ============================================================================
# Clock insertion latency
# ============================================================================

source [file join [file dirname [info script]] pnr_latency.tcl]

puts $handle [format "port latency min %.2f ps max %.2f ps" \
                $::env(DACL_PORT_LATENCY_MIN) $::env(DACL_PORT_LATENCY_MAX)]

# Rising arrival at the reference sink of the port delays, per corner
if {[info exists ::env(DACL_PORT_REFERENCE_PIN)] && $::env(DACL_PORT_REFERENCE_PIN) ne ""} {
  set reference_pin [get_pins $::env(DACL_PORT_REFERENCE_PIN)]
  foreach corner $::env(CORNERS) {
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 2 $reference_pin
    set arrival_text [sta::redirect_string_end]
    if {![regexp {\(core_clock \^\) r (-?[\d.]+):} $arrival_text -> arrival]} {
      error "no arrival at the reference sink at $corner"
    }
    puts $handle [format "port reference %-3s %.2f ps allowance %.2f ps" \
                    $corner $arrival $::env(DACL_PORT_REFERENCE_ALLOWANCE)]
  }
}

write_clock_latency $handle

# ============================================================================
# Routing
# ============================================================================

# A signal net with more than one pin and no wire was left open by the router.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted nets $unrouted"

close $handle
