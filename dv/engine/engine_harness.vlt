// ============================================================================
// engine_harness.vlt : internal signals the engine testbench reads
// ============================================================================

`verilator_config

// Chunk table, vector and lane metadata memories
public_flat_rw -module "*" -var "mem"

// Error reports of the update engine
public_flat_rw -module "dacl_update_engine" -var "engine_regs_err"

// Resync hold written by the interlock cases
public_flat_rw -module "engine_harness" -var "resync_hold"
