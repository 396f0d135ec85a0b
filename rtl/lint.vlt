// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants and helpers are shared by every build; each build leaves
// some constants, and the IPv4 half of the key helpers some address bits, unused
lint_off -rule UNUSEDPARAM -file "*dacl_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dacl_pkg.sv"

// Every tile delays the same slot tag; the resolver takes the one of tile 0
lint_off -rule UNUSEDSIGNAL -file "*dacl_top.sv" -match "*tile_resolve_tag_p11*"

// The first flop of the reset synchronizer is cleared asynchronously and
// loaded synchronously by design
lint_off -rule SYNCASYNCNET -file "*dacl_reset_sync.sv"

// The tile selects its chunks by profile; the key family is used downstream
lint_off -rule UNUSEDSIGNAL -file "*dacl_tile.sv" -match "*range_tile_key_p6*"
