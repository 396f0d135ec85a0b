// ============================================================================
// dacl_update_lane_pkg.sv : types and pickers of the update lane
// ============================================================================

package dacl_update_lane_pkg;

  import dacl_pkg::*;

  // ==========================================================================
  // Lane and vector unit handshakes
  // ==========================================================================

  // Per-ID state of the working set
  typedef struct packed {
    logic [VecIds-1:0] touched_set;
    logic [VecIds-1:0] touched_clear;
    logic [VecIds-1:0] owned;
    logic [VecIds-1:0] vacant;
    logic [VecIds-1:0] bit_known;
    logic [VecIds-1:0] bit_held;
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

  // Marked ID with the lowest key, by a pairwise tree
  function automatic logic [VecIdW-1:0] first_by_value(
      input logic [VecIds-1:0] bits, input logic [VecIds-1:0][ChunkW-1:0] keys);
    logic [VecIds-1:0]             marked;
    logic [VecIds-1:0][ChunkW-1:0] key;
    logic [VecIds-1:0][VecIdW-1:0] index;
    marked = bits;
    key    = keys;
    for (int i = 0; i < VecIds; i++) begin
      index[i] = VecIdW'(i);
    end
    for (int width = VecIds / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        if (marked[2*i+1] && (!marked[2*i] || key[2*i+1] < key[2*i])) begin
          marked[i] = 1'b1;
          key[i]    = key[2*i+1];
          index[i]  = index[2*i+1];
        end else begin
          marked[i] = marked[2*i];
          key[i]    = key[2*i];
          index[i]  = index[2*i];
        end
      end
    end
    return index[0];
  endfunction

endpackage
