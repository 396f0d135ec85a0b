// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants are shared by every build; a reduced build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/rtl/dacl_pkg.sv"
