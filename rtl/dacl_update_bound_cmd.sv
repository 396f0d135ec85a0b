// ============================================================================
// dacl_update_bound_cmd.sv : port boundary insert and remove
// ============================================================================

module dacl_update_bound_cmd
  import dacl_pkg::*;
  import dacl_update_pkg::*;
#(
    parameter int unsigned NumTiles = 12
) (
    input  logic                                        clk,
    input  logic                                        rst_n,

    // Command unit
    input  logic                                        cmd_bound_start,
    input  cmd_image_t                                  cmd_bound_image,
    output logic                                        bound_cmd_done,
    output status_e                                     bound_cmd_status,
    output lane_set_t                                   bound_cmd_lane_set,
    output logic                                        bound_cmd_select_set,
    output logic         [NumTiles-1:0][TileChunks-1:0] bound_cmd_select,

    // Boundary table
    output bound_req_t                                  bound_range_req,
    input  bound_rsp_t                                  range_engine_rsp,

    // Shadow profiles and table reads
    input  logic                                        shadow_bank,
    input  profile_e     [NumTiles-1:0]                 profile_bound_shadow,
    input  logic                                        seq_bound_rsp,
    input  seq_kind_e                                   seq_bound_rsp_kind,
    input  logic         [TableAddrW-1:0]               seq_bound_rsp_addr,
    input  chunk_rsp_t   [NumTiles-1:0][TileChunks-1:0] tile_bound_chunk_rsp,

    // Lanes and table sequencer
    input  logic                                        lane_bound_busy,
    input  logic                                        seq_bound_done,
    output lane_strobe_t                                bound_lane_strobe,
    output logic         [MaxTiles-1:0][VecIdW-1:0]     bound_lane_adjust_inc,
    output logic         [MaxTiles-1:0][VecIdW-1:0]     bound_lane_adjust_dec,
    output seq_start_t                                  bound_seq_start,
    output logic                                        bound_ingress_slot_req
);

  localparam logic [TableAddrW-1:0] LastWord = TableAddrW'(TableWords - 1);

  // Scans repeated after a rebuild of the engine copy
  localparam logic [1:0] RepairRetries = 2'd2;

  // ==========================================================================
  // Command fields
  // ==========================================================================

  typedef enum logic [3:0] {
    B_IDLE,
    B_PROBE,
    B_PROBE_WAIT,
    B_SCAN,
    B_SCAN_WAIT,
    B_REPAIR,
    B_EDIT,
    B_EDIT_WAIT,
    B_SHIFT,
    B_SHIFT_WAIT,
    B_ZERO,
    B_ZERO_WAIT,
    B_ADJUST,
    B_ADJUST_LOAD,
    B_ADJUST_APPLY,
    B_ADJUST_WB
  } state_e;

  state_e                  state_q;
  logic                    settle_q;
  logic [BoundaryIdxW-1:0] position_q;
  logic [1:0]              adjust_local_q;
  logic [1:0]              retry_count_q;
  cmd_head_t               head;
  logic                    add_boundary;
  logic                    restore_boundary;
  logic [PortW-1:0]        port_value;
  logic [BoundaryIdxW-1:0] restore_position;
  port_field_e             port_field;
  logic                    adjust_last;

  assign head         = cmd_head_t'(cmd_bound_image.word[CmdWordHead]);
  assign add_boundary = head.opcode == OP_ADD_BOUNDARY;
  assign restore_boundary = head.opcode == OP_RESTORE_BOUNDARY;
  assign port_value   = cmd_bound_image.word[CmdWordArg][15:0];
  assign restore_position = cmd_bound_image.word[CmdWordArg][16+:BoundaryIdxW];
  assign port_field   = head.field_dst ? PORT_FIELD_DST : PORT_FIELD_SRC;
  assign adjust_last  = 32'(adjust_local_q) * GangTiles + GangTiles >= NumTiles;

  // ==========================================================================
  // Scan captures
  // ==========================================================================

  logic [NumTiles-1:0]                port_eligible;
  logic [NumTiles-1:0][ChunkIdxW-1:0] port_chunk;
  logic [NumTiles-1:0][VecIdW-1:0]    capture_low;
  logic [NumTiles-1:0][VecIdW-1:0]    capture_high;
  logic [NumTiles-1:0][VecIdW-1:0]    capture_top;
  logic                               scan_error;
  logic                               scan_retry;
  logic                               scan_repair_busy;
  logic                               scan_differ;
  logic                               scan_repeat;

  dacl_update_bound_scan #(
      .NumTiles (NumTiles)
  ) u_bound_scan (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .shadow_bank               (shadow_bank),
      .engine_scan_profile       (profile_bound_shadow),
      .engine_scan_field_dst     (head.field_dst),
      .engine_scan_position      (position_q),
      .engine_scan_reset         (state_q == B_PROBE || state_q == B_REPAIR),
      .seq_scan_rsp              (seq_bound_rsp),
      .seq_scan_rsp_kind         (seq_bound_rsp_kind),
      .seq_scan_rsp_addr         (seq_bound_rsp_addr),
      .tile_scan_chunk_rsp       (tile_bound_chunk_rsp),
      .scan_engine_port_eligible (port_eligible),
      .scan_engine_port_chunk    (port_chunk),
      .scan_engine_low           (capture_low),
      .scan_engine_high          (capture_high),
      .scan_engine_top           (capture_top),
      .scan_engine_error         (scan_error),
      .scan_engine_retry         (scan_retry),
      .scan_engine_repair_busy   (scan_repair_busy),
      .scan_engine_differ        (scan_differ)
  );

  assign scan_repeat = scan_retry && retry_count_q != RepairRetries;

  // ==========================================================================
  // Completion
  // ==========================================================================

  // The sweep can mark a record of the list during the scan, so the edit is
  // judged again like the probe. It comes before the shifts, so that a
  // refused edit leaves every table as it was.
  status_e list_status;
  logic    list_refused;

  always_comb begin
    list_status = ST_DONE;
    if (range_engine_rsp.uncorrectable) begin
      list_status = ST_UNCORRECTABLE;
    end else if (add_boundary && range_engine_rsp.present) begin
      list_status = ST_BOUNDARY_PRESENT;
    end else if (add_boundary && range_engine_rsp.full) begin
      list_status = ST_BOUNDARY_LIST_FULL;
    end else if (!add_boundary && !range_engine_rsp.present) begin
      list_status = ST_BOUNDARY_ABSENT;
    end
  end

  assign list_refused = range_engine_rsp.valid && list_status != ST_DONE;

  always_comb begin
    bound_cmd_done   = 1'b0;
    bound_cmd_status = ST_DONE;
    unique case (state_q)
      B_PROBE_WAIT: begin
        bound_cmd_done   = list_refused;
        bound_cmd_status = list_status;
      end
      B_SCAN_WAIT: begin
        if (!settle_q && seq_bound_done && !scan_repeat) begin
          bound_cmd_done   = scan_error || scan_retry || (!add_boundary && scan_differ);
          bound_cmd_status = (scan_error || scan_retry) ? ST_UNCORRECTABLE : ST_BOUNDARY_IN_USE;
        end
      end
      B_EDIT_WAIT: begin
        if (!restore_boundary) begin
          bound_cmd_done   = list_refused;
          bound_cmd_status = list_status;
        end else begin
          bound_cmd_done = range_engine_rsp.valid;
          if (range_engine_rsp.present) begin
            bound_cmd_status = ST_BOUNDARY_PRESENT;
          end else if (range_engine_rsp.uncorrectable) begin
            bound_cmd_status = ST_UNCORRECTABLE;
          end else if (!range_engine_rsp.on_boundaries) begin
            bound_cmd_status = ST_OUT_OF_ORDER;
          end
        end
      end
      B_ADJUST_WB: begin
        bound_cmd_done = settle_q && !lane_bound_busy && adjust_last;
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Lane selection, strobes and sequencer starts
  // ==========================================================================

  logic [GangTiles-1:0][TileChunks-1:0] adjust_lanes;

  // Lanes of one count edit
  always_comb begin
    adjust_lanes = '0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      if (32'(adjust_local_q) == tile / GangTiles && port_eligible[tile]) begin
        adjust_lanes[tile%GangTiles][port_chunk[tile]] = 1'b1;
      end
    end
  end

  always_comb begin
    bound_cmd_lane_set = '{active_set: 1'b0, active: '0, target_set: 1'b0,
                           target: adjust_local_q};
    if (state_q == B_ADJUST) begin
      bound_cmd_lane_set.active_set = 1'b1;
      bound_cmd_lane_set.active     = adjust_lanes;
      bound_cmd_lane_set.target_set = 1'b1;
    end else if (state_q == B_ADJUST_WB && settle_q && !lane_bound_busy && adjust_last) begin
      bound_cmd_lane_set.active_set = 1'b1;
    end
  end

  assign bound_cmd_select_set = state_q == B_PROBE;

  for (genvar tile = 0; tile < NumTiles; tile++) begin : g_select
    for (genvar chunk = 0; chunk < TileChunks; chunk++) begin : g_chunk
      assign bound_cmd_select[tile][chunk] = port_eligible[tile] &&
                                             port_chunk[tile] == ChunkIdxW'(chunk);
    end
  end

  assign bound_ingress_slot_req = state_q == B_REPAIR;

  always_comb begin
    bound_lane_strobe           = '0;
    bound_lane_strobe.load      = state_q == B_ADJUST_LOAD && !settle_q;
    bound_lane_strobe.writeback = state_q == B_ADJUST_WB && !settle_q;
    bound_lane_strobe.adjust    = state_q == B_ADJUST_APPLY;
  end


  always_comb begin
    bound_seq_start = '{valid: 1'b0, kind: SEQ_SCAN, first: '0, last: LastWord, down: 1'b0};
    if (!settle_q) begin
      unique case (state_q)
        B_SCAN: begin
          bound_seq_start.valid = 1'b1;
          bound_seq_start.first = TableAddrW'(position_q);
        end
        B_SHIFT: begin
          bound_seq_start.valid = 1'b1;
          if (add_boundary) begin
            bound_seq_start.kind  = SEQ_SHIFT_UP;
            bound_seq_start.first = LastWord - 1'b1;
            bound_seq_start.last  = TableAddrW'(position_q);
            bound_seq_start.down  = 1'b1;
          end else begin
            bound_seq_start.kind  = SEQ_SHIFT_DOWN;
            bound_seq_start.first = TableAddrW'(position_q) + TableAddrW'(2);
            // Removing the highest boundary leaves no word to move
            if (position_q == BoundaryIdxW'(Boundaries - 1)) begin
              bound_seq_start.valid = 1'b0;
            end
          end
        end
        B_ZERO: begin
          bound_seq_start.valid = 1'b1;
          bound_seq_start.kind  = SEQ_ZERO;
          bound_seq_start.first = LastWord;
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q               <= B_IDLE;
      settle_q              <= 1'b0;
      position_q            <= '0;
      adjust_local_q        <= '0;
      retry_count_q         <= '0;
      bound_lane_adjust_inc <= '0;
      bound_lane_adjust_dec <= '0;
      bound_range_req       <= '0;
    end else begin
      settle_q        <= 1'b0;
      bound_range_req <= '0;

      unique case (state_q)
        B_IDLE: begin
          if (cmd_bound_start) begin
            retry_count_q <= '0;
            state_q       <= restore_boundary ? B_EDIT : B_PROBE;
          end
        end

        B_PROBE: begin
          bound_range_req <= '{valid: 1'b1, op: BOUND_PROBE, field: port_field,
                               value: port_value, value_hi: '0};
          state_q <= B_PROBE_WAIT;
        end

        B_PROBE_WAIT: begin
          if (range_engine_rsp.valid) begin
            position_q <= range_engine_rsp.position;
            state_q    <= bound_cmd_done ? B_IDLE : B_SCAN;
          end
        end

        // ------------------------------------------------------------------
        // Scan of the port tables
        // ------------------------------------------------------------------
        B_SCAN: begin
          state_q  <= B_SCAN_WAIT;
          settle_q <= 1'b1;
        end

        B_SCAN_WAIT: begin
          if (bound_cmd_done) begin
            state_q <= B_IDLE;
          end else if (!settle_q && seq_bound_done && scan_repeat) begin
            state_q <= B_REPAIR;
          end else if (!settle_q && seq_bound_done) begin
            adjust_local_q <= '0;
            for (int tile = 0; tile < NumTiles; tile++) begin
              if (add_boundary) begin
                bound_lane_adjust_inc[tile] <= capture_low[tile];
                bound_lane_adjust_dec[tile] <= capture_top[tile];
              end else begin
                bound_lane_adjust_inc[tile] <= '0;
                bound_lane_adjust_dec[tile] <= capture_high[tile];
              end
            end
            state_q <= B_EDIT;
          end
        end

        // The tile reads the lookup copy only in a maintenance slot, so
        // slots are requested until every rebuild has ended
        B_REPAIR: begin
          if (!scan_repair_busy) begin
            retry_count_q <= retry_count_q + 1'b1;
            state_q       <= B_SCAN;
          end
        end

        // ------------------------------------------------------------------
        // Boundary list edit
        // ------------------------------------------------------------------
        // A restore writes one record and moves no table entry
        B_EDIT: begin
          if (restore_boundary) begin
            bound_range_req <= '{valid: 1'b1, op: BOUND_RESTORE, field: port_field,
                                 value: port_value, value_hi: PortW'(restore_position)};
          end else begin
            bound_range_req <= '{valid: 1'b1,
                                 op: add_boundary ? BOUND_INSERT : BOUND_REMOVE,
                                 field: port_field, value: port_value,
                                 value_hi: PortW'(position_q)};
          end
          state_q <= B_EDIT_WAIT;
        end

        B_EDIT_WAIT: begin
          if (bound_cmd_done || (restore_boundary && range_engine_rsp.valid)) begin
            state_q <= B_IDLE;
          end else if (range_engine_rsp.valid) begin
            state_q <= B_SHIFT;
          end
        end

        // ------------------------------------------------------------------
        // Shifts of the port tables
        // ------------------------------------------------------------------
        B_SHIFT: begin
          state_q  <= B_SHIFT_WAIT;
          settle_q <= 1'b1;
        end

        B_SHIFT_WAIT: begin
          if (!settle_q && seq_bound_done) begin
            state_q <= add_boundary ? B_ADJUST : B_ZERO;
          end
        end

        B_ZERO: begin
          state_q  <= B_ZERO_WAIT;
          settle_q <= 1'b1;
        end

        B_ZERO_WAIT: begin
          if (!settle_q && seq_bound_done) begin
            adjust_local_q <= '0;
            state_q        <= B_ADJUST;
          end
        end

        // ------------------------------------------------------------------
        // Count edits, one local tile index at a time
        // ------------------------------------------------------------------
        B_ADJUST: begin
          state_q <= B_ADJUST_LOAD;
        end

        B_ADJUST_LOAD: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lane_bound_busy) begin
            state_q <= B_ADJUST_APPLY;
          end else begin
            settle_q <= 1'b1;
          end
        end

        B_ADJUST_APPLY: begin
          state_q <= B_ADJUST_WB;
        end

        B_ADJUST_WB: begin
          if (!settle_q) begin
            settle_q <= 1'b1;
          end else if (!lane_bound_busy) begin
            if (adjust_last) begin
              state_q <= B_IDLE;
            end else begin
              adjust_local_q <= adjust_local_q + 1'b1;
              state_q        <= B_ADJUST;
            end
          end else begin
            settle_q <= 1'b1;
          end
        end

        default: begin
          state_q <= B_IDLE;
        end
      endcase
    end
  end

  logic unused_bits;
  assign unused_bits = ^{head.reserved_hi, head.reserved_lo, head.rule_id, head.ipv6,
                         range_engine_rsp.lo_index, range_engine_rsp.hi_index};

endmodule
