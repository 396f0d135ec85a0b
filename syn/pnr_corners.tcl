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
