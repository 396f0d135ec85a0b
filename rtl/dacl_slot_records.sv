// ============================================================================
// dacl_slot_records.sv : slot records of one tile, lookup and master copies
// ============================================================================

module dacl_slot_records
  import dacl_pkg::*;
#(
    parameter  int unsigned SliceSlots   = Slots,
    parameter  int unsigned MasterCheckW = secded_check_w(SlotRecordW),
    parameter  int unsigned LookupW      = PrioW + 4,
    parameter  int unsigned WordSlots    = 4,
    parameter  int unsigned MasterW      = WordSlots * 2 * (SlotRecordW + MasterCheckW),
    localparam int unsigned SliceSlotW   = $clog2(SliceSlots)
) (
    input logic clk,
    input logic rst_n,

    // Lookup copy
    output logic [           1:0][SliceSlots-1:0]            records_valid,
    output logic [           1:0][SliceSlots-1:0][PrioW-1:0] records_prio,
    output logic [           1:0][SliceSlots-1:0]            records_bad,
    input  logic [SliceSlotW-1:0]                            select_slot,
    input  logic                                             select_bank,
    output logic                                             select_action_col,
    output logic                                             select_counter_gen,
    input  logic [SliceSlotW-1:0]                            check_slot,
    input  logic                                             check_bank,
    output logic                                             check_bad,

    // Engine write, both copies of the shadow bank
    input logic                                engine_wr_en,
    input logic [              SliceSlotW-1:0] engine_wr_slot,
    input logic [SlotRecordW+MasterCheckW-1:0] engine_wr_code,
    input logic [                 LookupW-1:0] engine_wr_lookup,

    // Engine read of the master copy
    input  logic                                    engine_rd_en,
    input  logic [SliceSlotW-$clog2(WordSlots)-1:0] engine_rd_word,
    output logic [                     MasterW-1:0] master_rd_word,

    // Epochs
    input  logic epoch_unit_resync,
    input  logic epoch_unit_shadow_bank,
    input  logic epoch_unit_resync_busy,
    output logic records_resync_busy,
    output logic records_init_done,

    // Master rebuild, reading the lookup copy through the minimum tree
    output logic                  rebuild_req,
    output logic [SliceSlotW-1:0] rebuild_slot,
    output logic                  rebuild_bank,
    input  logic                  rebuild_taken,
    input  logic                  rebuild_rsp_valid,
    input  logic [     PrioW-1:0] rebuild_rsp_prio,

    // Repair, sweep and rebuild reports, one address per kind
    output logic [           2:0] report_corrected,
    output logic [           2:0] report_uncorrectable,
    output logic                  report_corrected_lookup,
    output logic [SliceSlotW-1:0] report_corrected_slot,
    output logic                  report_corrected_bank,
    output logic [SliceSlotW-1:0] report_uncorrectable_slot,
    output logic                  report_uncorrectable_bank
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Lanes = WordSlots * 2;
  localparam int unsigned MasterWords = SliceSlots / WordSlots;
  localparam int unsigned MasterAddrW = $clog2(MasterWords);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned RecordIdxW = SliceSlotW + 1;
  localparam int unsigned Records = 2 * SliceSlots;
  localparam int unsigned RepairCool = 3;

  // The sweep walks every {bank, slot} index and the master address needs
  // at least one bit, so the slot count is a power of two of two words or more
  if (((SliceSlots & (SliceSlots - 1)) != 0) || (SliceSlots < 2 * WordSlots)) begin : g_size_check
    $error("SliceSlots must be a power of two and at least 2 * WordSlots");
  end

  typedef struct packed {
    logic             parity;
    logic             valid;
    logic [PrioW-1:0] prio;
    logic             action_col;
    logic             counter_gen;
  } lookup_record_t;

  typedef struct packed {
    logic [MasterCheckW-1:0] check;
    slot_record_t            data;
  } master_code_t;

  typedef master_code_t [Lanes-1:0] master_word_t;

  typedef struct packed {
    logic                  valid;
    logic                  repair;
    logic [SliceSlotW-1:0] slot;
    logic                  bank;
    logic                  dropped;
  } job_t;

  localparam int unsigned WordLsb = LaneW - 1;

  // ==========================================================================
  // Initialization
  // ==========================================================================

  logic                   init_q;
  logic [MasterAddrW-1:0] init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == MasterAddrW'(MasterWords - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign records_init_done = !init_q;

  // ==========================================================================
  // Master resync
  // ==========================================================================

  logic                   resync_read_q;
  logic                   resync_write_q;
  logic [MasterAddrW-1:0] resync_read_addr_q;
  logic [MasterAddrW-1:0] resync_write_addr_q;
  logic                   resync_bank_q;
  logic                   hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_read_q       <= 1'b0;
      resync_write_q      <= 1'b0;
      resync_read_addr_q  <= '0;
      resync_write_addr_q <= '0;
      resync_bank_q       <= 1'b0;
    end else begin
      resync_write_q      <= resync_read_q;
      resync_write_addr_q <= resync_read_addr_q;
      if (epoch_unit_resync) begin
        resync_read_q      <= 1'b1;
        resync_read_addr_q <= '0;
        resync_bank_q      <= epoch_unit_shadow_bank;
      end else if (resync_read_q) begin
        resync_read_addr_q <= resync_read_addr_q + 1'b1;
        if (resync_read_addr_q == MasterAddrW'(MasterWords - 1)) begin
          resync_read_q <= 1'b0;
        end
      end
    end
  end

  assign records_resync_busy = resync_read_q || resync_write_q;
  assign hold = init_q || epoch_unit_resync || epoch_unit_resync_busy || records_resync_busy;

  // ==========================================================================
  // Lookup copy
  // ==========================================================================

  lookup_record_t [           1:0][SliceSlots-1:0] lookup_q;
  logic           [           1:0][SliceSlots-1:0] bad_q;
  logic           [           1:0][SliceSlots-1:0] poison_q;
  logic                                            port_wr_en;
  logic           [SliceSlotW-1:0]                 port_wr_slot;
  logic                                            port_wr_bank;
  lookup_record_t                                  port_wr_record;
  logic                                            repair_wr_en;
  logic           [SliceSlotW-1:0]                 repair_wr_slot;
  logic                                            repair_wr_bank;
  lookup_record_t                                  repair_wr_record;
  logic                                            poison_set;
  logic                                            rebuild_poison;
  logic           [SliceSlotW-1:0]                 rebuild_slot_q;
  logic                                            rebuild_bank_q;

  // The engine owns the port in the cycles it writes
  assign port_wr_en     = engine_wr_en || repair_wr_en;
  assign port_wr_slot   = engine_wr_en ? engine_wr_slot : repair_wr_slot;
  assign port_wr_bank   = engine_wr_en ? epoch_unit_shadow_bank : repair_wr_bank;
  assign port_wr_record = engine_wr_en ? lookup_record_t'(engine_wr_lookup) : repair_wr_record;

  // One process per record
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar slot = 0; slot < SliceSlots; slot++) begin : g_slot
      logic copy_en;
      logic write_en;
      logic poison_en;

      assign copy_en = epoch_unit_resync && (epoch_unit_shadow_bank == 1'(bank));
      assign write_en = port_wr_en && (port_wr_bank == 1'(bank)) && (port_wr_slot == SliceSlotW'(slot));
      assign poison_en = (poison_set && (repair_wr_bank == 1'(bank)) &&
                          (repair_wr_slot == SliceSlotW'(slot))) ||
                         (rebuild_poison && (rebuild_bank_q == 1'(bank)) &&
                          (rebuild_slot_q == SliceSlotW'(slot)));

      // Data flops have no reset. Initialization clears them.
      always_ff @(posedge clk) begin
        if (init_q) begin
          lookup_q[bank][slot] <= '0;
        end else if (copy_en) begin
          lookup_q[bank][slot] <= lookup_q[1-bank][slot];
        end else if (write_en) begin
          lookup_q[bank][slot] <= port_wr_record;
        end
      end

      // A record bad in both copies stays poisoned until it is written again
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          poison_q[bank][slot] <= 1'b0;
        end else if (init_q || copy_en || write_en) begin
          poison_q[bank][slot] <= 1'b0;
        end else if (poison_en) begin
          poison_q[bank][slot] <= 1'b1;
        end
      end

      assign records_valid[bank][slot] = lookup_q[bank][slot].valid;
      assign records_prio[bank][slot]  = lookup_q[bank][slot].prio;
      assign records_bad[bank][slot]   = ^lookup_q[bank][slot];
    end
  end

  // Bad flags for the repair port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= '0;
    end else begin
      bad_q <= init_q ? '0 : records_bad;
    end
  end

  // Registered bad flag of the winner, one stage after its selection
  assign check_bad = bad_q[check_bank][check_slot];

  // Winner's rule bits by slot index, with the valid and parity bits that
  // a master rebuild also needs
  typedef struct packed {
    logic parity;
    logic valid;
    logic action_col;
    logic counter_gen;
  } select_bits_t;

  select_bits_t [SliceSlots-1:0] select_column;
  select_bits_t                  select_bits;
  logic                          select_valid;
  logic                          select_parity;

  for (genvar slot = 0; slot < SliceSlots; slot++) begin : g_select
    select_bits_t [1:0] bank_bits;

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign bank_bits[bank] = '{
              parity: lookup_q[bank][slot].parity,
              valid: lookup_q[bank][slot].valid,
              action_col: lookup_q[bank][slot].action_col,
              counter_gen: lookup_q[bank][slot].counter_gen
          };
    end

    assign select_column[slot] = bank_bits[select_bank];
  end

  assign select_bits        = select_column[select_slot];
  assign select_action_col  = select_bits.action_col;
  assign select_counter_gen = select_bits.counter_gen;
  assign select_valid       = select_bits.valid;
  assign select_parity      = select_bits.parity;

  // ==========================================================================
  // Repair pick
  // ==========================================================================

  logic [   Records-1:0] candidate;
  logic                  candidate_any;
  logic [RecordIdxW-1:0] candidate_index;
  logic                  pick_q;
  logic [RecordIdxW-1:0] pick_index_q;
  logic [           1:0] cool_q;
  logic                  issue_repair;

  // The live parity keeps a record that was just rewritten out of the pick
  assign candidate = bad_q & records_bad & ~poison_q;

  // Lowest record first, through a tree of pairs
  for (genvar level = 0; level <= RecordIdxW; level++) begin : g_pick
    localparam int unsigned Nodes = Records >> level;

    logic [Nodes-1:0]                 found;
    logic [Nodes-1:0][RecordIdxW-1:0] index;

    if (level == 0) begin : g_leaf
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign found[node] = candidate[node];
        assign index[node] = RecordIdxW'(node);
      end
    end else begin : g_pair
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign found[node] = g_pick[level-1].found[2*node] || g_pick[level-1].found[2*node+1];
        assign index[node] = g_pick[level-1].found[2*node] ? g_pick[level-1].index[2*node] :
            g_pick[level-1].index[2*node+1];
      end
    end
  end

  assign candidate_any   = g_pick[RecordIdxW].found[0];
  assign candidate_index = g_pick[RecordIdxW].index[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q       <= 1'b0;
      pick_index_q <= '0;
      cool_q       <= '0;
    end else begin
      if (cool_q != '0) begin
        cool_q <= cool_q - 1'b1;
      end
      if (hold) begin
        pick_q <= 1'b0;
      end else if (issue_repair) begin
        pick_q <= 1'b0;
        cool_q <= 2'(RepairCool);
      end else if (!pick_q && (cool_q == '0) && candidate_any) begin
        pick_q       <= 1'b1;
        pick_index_q <= candidate_index;
      end
    end
  end

  // ==========================================================================
  // Master read port
  // ==========================================================================

  logic                   issue_free;
  logic                   issue_sweep;
  logic [ RecordIdxW-1:0] sweep_index_q;
  logic [MasterAddrW-1:0] ram_rd_addr;
  logic                   ram_rd_en;
  job_t                   job_a;
  logic [ RecordIdxW-1:0] issue_index;
  logic                   sweep_skip;

  assign issue_free   = !hold && !engine_rd_en;
  assign issue_repair = issue_free && pick_q;
  assign issue_sweep  = issue_free && !pick_q;
  assign issue_index  = issue_repair ? pick_index_q : sweep_index_q;

  // Record index is {bank, slot}
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q <= '0;
    end else if (issue_sweep) begin
      sweep_index_q <= sweep_index_q + 1'b1;
    end
  end

  always_comb begin
    ram_rd_en   = 1'b1;
    ram_rd_addr = issue_index[SliceSlotW-1:WordLsb];
    if (resync_read_q) begin
      ram_rd_addr = resync_read_addr_q;
    end else if (engine_rd_en) begin
      ram_rd_addr = engine_rd_word;
    end else if (hold) begin
      ram_rd_en = 1'b0;
    end
  end

  // ==========================================================================
  // Repair and sweep pipeline
  // ==========================================================================

  // A job is dropped when either copy of its record is written between the
  // master read and the write-back, or when a resync starts.
  function automatic logic job_hit(input logic [SliceSlotW-1:0] slot, input logic bank);
    return engine_wr_en && (engine_wr_slot == slot) && (epoch_unit_shadow_bank == bank);
  endfunction

  job_t         job_b_q;
  job_t         job_c_q;
  master_word_t ram_rd_word;
  master_code_t job_b_code;
  slot_record_t job_b_data;
  logic         job_b_single;
  logic         job_b_double;
  slot_record_t job_c_data_q;
  logic         job_c_single_q;
  logic         job_c_double_q;
  logic         job_c_drop;
  logic         job_c_poisoned;
  logic         repair_parity;

  always_comb begin
    job_a = '{
        valid: issue_repair || (issue_sweep && !sweep_skip),
        repair: issue_repair,
        slot: issue_index[SliceSlotW-1:0],
        bank: issue_index[SliceSlotW],
        dropped: 1'b0
    };
    job_a.dropped = job_hit(job_a.slot, job_a.bank);
  end

  assign job_b_code = ram_rd_word[{job_b_q.slot[WordLsb-1:0], job_b_q.bank}];

  dacl_secded_dec #(
      .DataW(SlotRecordW)
  ) u_job_decode (
      .data          (job_b_code.data),
      .check         (job_b_code.check),
      .data_corrected(job_b_data),
      .single_error  (job_b_single),
      .double_error  (job_b_double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_b_q        <= '0;
      job_c_q        <= '0;
      job_c_single_q <= 1'b0;
      job_c_double_q <= 1'b0;
    end else begin
      job_b_q         <= job_a;
      job_c_q         <= job_b_q;
      job_c_q.dropped <= job_b_q.dropped || job_hit(job_b_q.slot, job_b_q.bank) || hold;
      job_c_single_q  <= job_b_single;
      job_c_double_q  <= job_b_double;
      if (hold) begin
        job_b_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_b_q.valid) begin
      job_c_data_q <= job_b_data;
    end
  end

  // The lookup port is the engine's in the cycles it writes this tile
  assign job_c_drop = !job_c_q.valid || job_c_q.dropped || job_hit(
      job_c_q.slot, job_c_q.bank
  ) || hold || engine_wr_en;
  assign repair_wr_en = !job_c_drop && !job_c_double_q;
  assign repair_wr_slot = job_c_q.slot;
  assign repair_wr_bank = job_c_q.bank;
  assign repair_parity = ^{
    job_c_data_q.valid, job_c_data_q.prio, job_c_data_q.action_col, job_c_data_q.counter_gen
  };
  assign repair_wr_record = '{
          parity: repair_parity,
          valid: job_c_data_q.valid,
          prio: job_c_data_q.prio,
          action_col: job_c_data_q.action_col,
          counter_gen: job_c_data_q.counter_gen
      };
  assign poison_set = !job_c_drop && job_c_double_q && job_c_q.repair;

  // The sweep does not report a poisoned record again
  assign job_c_poisoned = poison_q[job_c_q.bank][job_c_q.slot];

  // ==========================================================================
  // Master rebuild
  // ==========================================================================

  // A master record found uncorrectable by the sweep is rebuilt from the
  // lookup copy. The resolver reads the lookup record through this tile's
  // minimum tree in a slot that has no match in the tile, and the record is
  // written back when its parity holds. The lookup copy has no stale bit,
  // so an invalid record is rebuilt as stale, which makes the engine clear
  // the slot's bit everywhere before it reuses the slot.
  typedef enum logic [1:0] {
    REBUILD_IDLE   = 2'd0,
    REBUILD_WAIT   = 2'd1,
    REBUILD_FLIGHT = 2'd2,
    REBUILD_WRITE  = 2'd3
  } rebuild_state_e;

  rebuild_state_e                    rebuild_state_q;
  logic                              rebuild_dropped_q;
  slot_record_t                      rebuild_record_q;
  logic                              rebuild_start;
  logic                              rebuild_hit;
  lookup_record_t                    rebuild_lookup;
  logic                              rebuild_good;
  logic                              rebuild_wr_en;
  logic                              rebuild_done;
  logic           [MasterCheckW-1:0] rebuild_check;

  // The sweep steps over the record of a pending rebuild. A stall holds the
  // rebuild but not the sweep, which would otherwise read the record again
  // on every pass and report it uncorrectable before the rebuild reports it.
  assign sweep_skip = (rebuild_state_q != REBUILD_IDLE) &&
                      (sweep_index_q == {rebuild_bank_q, rebuild_slot_q});

  assign rebuild_start = !job_c_drop && job_c_double_q && !job_c_q.repair && !job_c_poisoned &&
                         (rebuild_state_q == REBUILD_IDLE);
  assign rebuild_hit = job_hit(rebuild_slot_q, rebuild_bank_q) || hold;
  assign rebuild_req = (rebuild_state_q == REBUILD_WAIT) && !hold;
  assign rebuild_slot = rebuild_slot_q;
  assign rebuild_bank = rebuild_bank_q;

  assign rebuild_lookup = '{
          parity: select_parity,
          valid: select_valid,
          prio: rebuild_rsp_prio,
          action_col: select_action_col,
          counter_gen: select_counter_gen
      };
  assign rebuild_good = !(^rebuild_lookup);
  assign rebuild_poison = (rebuild_state_q == REBUILD_FLIGHT) && rebuild_rsp_valid &&
                          !rebuild_dropped_q && !rebuild_hit && !rebuild_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_state_q   <= REBUILD_IDLE;
      rebuild_slot_q    <= '0;
      rebuild_bank_q    <= 1'b0;
      rebuild_dropped_q <= 1'b0;
      rebuild_record_q  <= '0;
    end else begin
      unique case (rebuild_state_q)
        REBUILD_IDLE: begin
          if (rebuild_start) begin
            rebuild_state_q   <= REBUILD_WAIT;
            rebuild_slot_q    <= job_c_q.slot;
            rebuild_bank_q    <= job_c_q.bank;
            rebuild_dropped_q <= 1'b0;
          end
        end
        REBUILD_WAIT: begin
          if (rebuild_taken) begin
            rebuild_state_q   <= REBUILD_FLIGHT;
            rebuild_dropped_q <= rebuild_hit;
          end else if (rebuild_hit) begin
            rebuild_state_q <= REBUILD_IDLE;
          end
        end
        REBUILD_FLIGHT: begin
          if (rebuild_hit) begin
            rebuild_dropped_q <= 1'b1;
          end
          if (rebuild_rsp_valid) begin
            rebuild_state_q <= (rebuild_dropped_q || rebuild_hit || !rebuild_good) ?
                REBUILD_IDLE : REBUILD_WRITE;
            rebuild_record_q <= '{
                valid: rebuild_lookup.valid,
                stale: !rebuild_lookup.valid,
                prio: rebuild_lookup.prio,
                action_col: rebuild_lookup.action_col,
                counter_gen: rebuild_lookup.counter_gen
            };
          end
        end
        REBUILD_WRITE: begin
          if (rebuild_hit || rebuild_wr_en) begin
            rebuild_state_q <= REBUILD_IDLE;
          end
        end
        default: begin
          rebuild_state_q <= REBUILD_IDLE;
        end
      endcase
    end
  end

  dacl_secded_enc #(
      .DataW(SlotRecordW)
  ) u_rebuild_encode (
      .data (rebuild_record_q),
      .check(rebuild_check)
  );

  // ==========================================================================
  // Master RAM
  // ==========================================================================

  logic                            ram_wr_en;
  logic         [ MasterAddrW-1:0] ram_wr_addr;
  master_word_t                    ram_wr_word;
  master_word_t                    ram_wr_mask;
  master_code_t                    fix_code;
  logic         [MasterCheckW-1:0] fix_check;
  logic                            fix_wr_en;

  dacl_secded_enc #(
      .DataW(SlotRecordW)
  ) u_fix_encode (
      .data (job_c_data_q),
      .check(fix_check)
  );

  assign fix_code  = '{check: fix_check, data: job_c_data_q};
  assign fix_wr_en = repair_wr_en && job_c_single_q;

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = job_c_q.slot[SliceSlotW-1:WordLsb];
    ram_wr_word = '0;
    ram_wr_mask = '0;
    if (init_q) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = init_addr_q;
      ram_wr_mask = '1;
    end else if (resync_write_q) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = resync_write_addr_q;
      for (int slot = 0; slot < WordSlots; slot++) begin
        ram_wr_word[2*slot+resync_bank_q] = ram_rd_word[2*slot+(1-resync_bank_q)];
        ram_wr_mask[2*slot+resync_bank_q] = '1;
      end
    end else if (engine_wr_en) begin
      ram_wr_en = 1'b1;
      ram_wr_addr = engine_wr_slot[SliceSlotW-1:WordLsb];
      ram_wr_word[{engine_wr_slot[WordLsb-1:0], epoch_unit_shadow_bank}] = engine_wr_code;
      ram_wr_mask[{engine_wr_slot[WordLsb-1:0], epoch_unit_shadow_bank}] = '1;
    end else if (fix_wr_en) begin
      ram_wr_en = 1'b1;
      ram_wr_word[{job_c_q.slot[WordLsb-1:0], job_c_q.bank}] = fix_code;
      ram_wr_mask[{job_c_q.slot[WordLsb-1:0], job_c_q.bank}] = '1;
    end else if (rebuild_wr_en) begin
      ram_wr_en = 1'b1;
      ram_wr_addr = rebuild_slot_q[SliceSlotW-1:WordLsb];
      ram_wr_word[{
        rebuild_slot_q[WordLsb-1:0], rebuild_bank_q
      }] =
      '{check: rebuild_check, data: rebuild_record_q};
      ram_wr_mask[{rebuild_slot_q[WordLsb-1:0], rebuild_bank_q}] = '1;
    end
  end

  assign rebuild_wr_en = (rebuild_state_q == REBUILD_WRITE) && !rebuild_hit && !init_q &&
                         !resync_write_q && !engine_wr_en && !fix_wr_en;
  assign rebuild_done = rebuild_wr_en;

  dacl_ram_1r1w #(
      .Width(MasterW),
      .Depth(MasterWords)
  ) u_master (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_word),
      .wr_mask(ram_wr_mask),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_word)
  );

  assign master_rd_word = ram_rd_word;

  // ==========================================================================
  // Reports
  // ==========================================================================

  logic [2:0] job_corrected;
  logic [2:0] job_uncorrectable;
  logic [2:0] rebuild_uncorrectable;

  // A master record handed to the rebuild is reported by the rebuild
  always_comb begin
    job_corrected     = '0;
    job_uncorrectable = '0;
    if (!job_c_drop && !rebuild_start && !(job_c_double_q && !job_c_q.repair && job_c_poisoned)) begin
      if (job_c_double_q) begin
        job_uncorrectable = job_c_q.repair ? 3'd2 : 3'd1;
      end else begin
        job_corrected = 3'(job_c_q.repair) + 3'(job_c_single_q);
      end
    end
  end

  // A record bad in both copies counts once per copy
  assign rebuild_uncorrectable = rebuild_poison ? 3'd2 : 3'd0;

  // The repair or sweep job and the rebuild can report in one cycle, on
  // two records. Both are counted, and each kind names the job's record
  // ahead of the rebuild's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_corrected          <= '0;
      report_uncorrectable      <= '0;
      report_corrected_lookup   <= 1'b0;
      report_corrected_slot     <= '0;
      report_corrected_bank     <= 1'b0;
      report_uncorrectable_slot <= '0;
      report_uncorrectable_bank <= 1'b0;
    end else begin
      report_corrected     <= job_corrected + 3'(rebuild_done);
      report_uncorrectable <= job_uncorrectable + rebuild_uncorrectable;
      if (job_corrected != '0) begin
        report_corrected_lookup <= job_c_q.repair && !job_c_single_q;
        report_corrected_slot   <= job_c_q.slot;
        report_corrected_bank   <= job_c_q.bank;
      end else begin
        report_corrected_lookup <= 1'b0;
        report_corrected_slot   <= rebuild_slot_q;
        report_corrected_bank   <= rebuild_bank_q;
      end
      if (job_uncorrectable != '0) begin
        report_uncorrectable_slot <= job_c_q.slot;
        report_uncorrectable_bank <= job_c_q.bank;
      end else begin
        report_uncorrectable_slot <= rebuild_slot_q;
        report_uncorrectable_bank <= rebuild_bank_q;
      end
    end
  end

endmodule
