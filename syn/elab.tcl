# ============================================================================
# elab.tcl : Yosys elaboration check of the whole design
# ============================================================================

# The top of TILES tiles alone, or else the 1, 3 and 12-tile tops together
if {[info exists ::env(TILES)]} {
    set top     dacl_top
    set sources [list -G NumTiles=$::env(TILES)]
} else {
    set top     dacl_elab_sizes
    set sources [list syn/dacl_elab_sizes.sv]
}

# Read and elaborate. With instance caching on, instances of equal
# parameters share one module, so every distinct unit is built and checked
# once however many tiles or sizes use it.
yosys read_slang -f rtl/dacl.f {*}$sources --top $top --keep-hierarchy --disable-instance-caching=false
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven, multiply driven and combinational loops
yosys check -assert -noinit
