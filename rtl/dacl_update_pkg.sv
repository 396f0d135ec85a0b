// ============================================================================
// dacl_update_pkg.sv : types shared by the update engine units
// ============================================================================

package dacl_update_pkg;

  import dacl_pkg::*;

  // Table sequencer passes
  typedef enum logic [2:0] {
    SEQ_WALK,
    SEQ_REWRITE,
    SEQ_RESYNC,
    SEQ_CLEAR,
    SEQ_SCAN,
    SEQ_SHIFT_UP,
    SEQ_SHIFT_DOWN,
    SEQ_ZERO
  } seq_kind_e;

  // Match setting of one lane
  typedef struct packed {
    logic              range_mode;
    logic              range_dst;
    logic [ChunkW-1:0] value;
    logic [ChunkW-1:0] mask;
  } chunk_config_t;

endpackage
