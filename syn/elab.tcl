# ============================================================================
# elab.tcl : Yosys elaboration check of the whole design
# ============================================================================

yosys -import

set tiles $::env(TILES)

# Read and elaborate
read_slang -f rtl/dacl.f --top dacl_top -G NumTiles=$tiles
hierarchy -check -top dacl_top
proc
opt_clean

# No latch anywhere
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven, multiply driven and combinational loops
check -assert -noinit
