// ============================================================================
// dacl_update_lane_pkg.sv : types and pickers of the update lane
// ============================================================================

package dacl_update_lane_pkg;

  import dacl_pkg::*;

  // ==========================================================================
  // Re-reads of walk words answered during an E rebuild
  // ==========================================================================

  // A lane keeps at most two such words, and reads them again in rounds of
  // two cycles, at most this many rounds in one command
  localparam int unsigned RereadRounds = 2;

  // ==========================================================================
  // Lane and vector unit handshakes
  // ==========================================================================

  // Working-set state of one ID
  typedef struct packed {
    logic touched_set;
    logic touched_clear;
    logic owned;
    logic vacant;
    logic bit_known;
    logic bit_held;
  } lane_id_state_t;

  // Pair in progress and its chained successor
  typedef struct packed {
    logic [VecIdW-1:0] pair_id;
    logic              pair_bit;
    logic [VecIdW-1:0] chain_id;
    logic              chain_bit;
  } lane_pair_t;

  // Outcome of a vector response
  typedef struct packed {
    logic              read_now;
    logic              chain_now;
    logic              pair_complete;
    logic              pair_defer;
    logic              pair_stay;
    logic              chain_done;
    logic              chain_defer;
    logic              chain_stay;
    logic              map_write;
    logic [VecIdW-1:0] map_value;
    logic              alloc_take;
    logic [VecIdW-1:0] alloc_id;
    logic [SigW-1:0]   alloc_sig;
  } lane_vec_step_t;

  // ==========================================================================
  // ID pickers
  // ==========================================================================

  function automatic logic [VecIdW-1:0] lowest(input logic [VecIds-1:0] bits);
    logic [VecIdW-1:0] index;
    index = '0;
    for (int i = VecIds - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = VecIdW'(i);
      end
    end
    return index;
  endfunction

  // Candidate of the next pair search
  typedef struct packed {
    logic              marked;
    logic [ChunkW-1:0] key;
    logic [VecIdW-1:0] id;
  } lane_pick_t;

  // Marked candidate with the lower key, the lower one on a tie
  function automatic lane_pick_t pick_first(input lane_pick_t low, input lane_pick_t high);
    return (high.marked && (!low.marked || high.key < low.key)) ? high : low;
  endfunction

endpackage
