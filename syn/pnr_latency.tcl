# ============================================================================
# pnr_latency.tcl : clock insertion latency of a unit per corner
# ============================================================================

# Earliest and latest rising arrival over the sinks of core_clock. A unit
# without a clock port has no sinks and reports none.
proc write_clock_latency {handle} {
  foreach corner $::env(CORNERS) {
    sta::redirect_string_begin
    report_clock_latency -clocks core_clock -scenes $corner -digits 2
    set latency_text [sta::redirect_string_end]

    set earliest ""
    set in_rise 0
    foreach line [split $latency_text "\n"] {
      if {[string match "rise -> rise*" $line]} {
        set in_rise 1
      } elseif {$in_rise && [regexp {^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+latency$} $line -> earliest latest]} {
        break
      }
    }

    if {$earliest ne ""} {
      puts $handle [format "latency %-3s min %.2f ps max %.2f ps" $corner $earliest $latest]
    } elseif {[llength [get_ports -quiet clk]] == 0} {
      puts $handle [format "latency %-3s none" $corner]
    } else {
      error "no clock latency at $corner"
    }
  }
}
