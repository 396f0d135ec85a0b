# ============================================================================
# pnr_latency_cts.tcl : clock latency after tree synthesis, before repair
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb 4_cts.sdc

# Without wire parasitics the tree reads well under half of its latency
estimate_parasitics -placement

source [file join [file dirname [info script]] pnr_latency.tcl]

set handle [open $::env(REPORTS_DIR)/4_latency.rpt w]
write_clock_latency $handle
close $handle

# Sink names for the reference pin table of config.mk
foreach corner $::env(CORNERS) {
  report_clock_latency -clocks core_clock -scenes $corner -digits 2
}
