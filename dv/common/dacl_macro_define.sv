// ============================================================================
// dacl_macro_define.sv : selects the ASAP7 macro mapping in simulation
// ============================================================================

`define DACL_ASAP7_MACROS
