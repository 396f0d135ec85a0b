# ============================================================================
# pnr_clock_pin.tcl : clock pin placement before the signal pins
# ============================================================================

# The clock pin goes on M7 at the middle of the top edge, a layer above the
# signal pins. On M4 or M5 beside a signal pin one track away, the route of
# the clock left a spacing violation that the router never cleared.
set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]

set clock_x [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set clock_y [expr {[$die yMax] / double($dbu)}]

if {[$block findBTerm clk] ne "NULL"} {
  place_pin -pin_name clk -layer M7 -location [list $clock_x $clock_y] -force_to_die_boundary
}
