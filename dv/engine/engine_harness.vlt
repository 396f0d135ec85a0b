// ============================================================================
// engine_harness.vlt : internal signals the engine testbench reads, and the
// lint waivers of the harness
// ============================================================================

`verilator_config

// Chunk table, vector and lane metadata memories
public_flat_rw -module "*" -var "mem"

// Error reports of the update engine
public_flat_rw -module "dacl_update_engine" -var "engine_regs_err"

// Error reports and engine port of the port range encoder
public_flat_rw -module "dacl_port_range" -var "range_regs_err"
public_flat_rw -module "dacl_port_range" -var "engine_range_req"
public_flat_rw -module "dacl_port_range" -var "range_engine_rsp"

// Boundary check words that the boundary cases upset
public_flat_rw -module "dacl_port_bounds" -var "count_word_check_q"
public_flat_rw -module "dacl_port_bounds" -var "check_q"

// Boundary values and counts that the decode cases read and rewrite
public_flat_rw -module "dacl_port_bounds" -var "count_word_q"
public_flat_rw -module "dacl_port_bounds" -var "value_q"

// Sweep address, at which a boundary case times its command
public_flat_rw -module "dacl_port_bounds" -var "sweep_addr_q"

// Resync hold written by the interlock cases
public_flat_rw -module "engine_harness" -var "resync_hold"

// Error reports and injection completions of every error source go to the
// register block in the top level, which the harness leaves out
lint_off -rule UNUSEDSIGNAL -file "*engine_harness.sv" -match "*'unit_regs_err'"
lint_off -rule UNUSEDSIGNAL -file "*engine_harness.sv" -match "*'unit_regs_inject_done'"
lint_off -rule UNUSEDSIGNAL -file "*engine_harness.sv" -match "*'tile_regs_err'"
