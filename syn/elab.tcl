# ============================================================================
# elab.tcl : Yosys elaboration check of the whole design
# ============================================================================

set tiles $::env(TILES)

# Read and elaborate, one module per instance
yosys read_slang -f rtl/dacl.f --top dacl_top -G NumTiles=$tiles --keep-hierarchy
yosys hierarchy -check -top dacl_top
yosys proc
yosys opt_clean

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven, multiply driven and combinational loops
yosys check -assert -noinit
