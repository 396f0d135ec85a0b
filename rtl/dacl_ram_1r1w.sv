// ============================================================================
// dacl_ram_1r1w.sv : one-read one-write RAM wrapper with bit mask
// ============================================================================

module dacl_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic [        Width-1:0] wr_mask,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
);

`ifdef DACL_ASAP7_MACROS
  localparam int unsigned AW = $clog2(Depth);
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacro = (Width * Depth) > FlopBits;

  // ==========================================================================
  // Macro selection
  // ==========================================================================

  localparam int unsigned Shapes = 3;
  localparam int unsigned ShapeIdxW = $clog2(Shapes);

  typedef int unsigned shape_table_t[Shapes];

  // fakeregfile shapes. Area is the LEF outline plus a 2 um halo on each side,
  // in 0.01 um2. Every macro is also charged 400 um2 for pin access and
  // placement, so that an array is not spread over dozens of small macros.
  localparam shape_table_t ShapeWords = '{128, 64, 32};
  localparam shape_table_t ShapeBits = '{64, 64, 46};
  localparam shape_table_t ShapeArea = '{46474, 39552, 20966};
  localparam longint unsigned MacroOverhead = 40000;

  function automatic longint unsigned shape_cost(input int unsigned words, input int unsigned bits,
                                                 input int unsigned area, input int unsigned width);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + words - 1) / words;
    cols = (width + bits - 1) / bits;
    return longint'(rows) * longint'(cols) * (longint'(area) + MacroOverhead);
  endfunction

  function automatic int unsigned best_shape(input int unsigned width);
    int unsigned     best;
    longint unsigned cost;
    longint unsigned best_cost;
    best      = 0;
    best_cost = '1;
    for (int unsigned s = 0; s < Shapes; s++) begin
      cost = shape_cost(ShapeWords[s], ShapeBits[s], ShapeArea[s], width);
      if (cost < best_cost) begin
        best      = s;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Full columns of one shape, then the leftover bits on their own best shape
  function automatic int unsigned main_shape();
    int unsigned                     best;
    int unsigned                     cols;
    int unsigned                     rest;
    logic            [ShapeIdxW-1:0] rest_shape;
    longint unsigned                 cost;
    longint unsigned                 best_cost;
    best      = 0;
    best_cost = '1;
    for (int unsigned s = 0; s < Shapes; s++) begin
      cols = Width / ShapeBits[s];
      rest = Width - cols * ShapeBits[s];
      cost = (cols > 0) ?
          shape_cost(ShapeWords[s], ShapeBits[s], ShapeArea[s], cols * ShapeBits[s]) : 0;
      if (rest > 0) begin
        rest_shape = ShapeIdxW'(best_shape(rest));
        cost += shape_cost(
            ShapeWords[rest_shape], ShapeBits[rest_shape], ShapeArea[rest_shape], rest
        );
      end
      if (cost < best_cost) begin
        best      = s;
        best_cost = cost;
      end
    end
    return best;
  endfunction
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macros
`ifdef DACL_ASAP7_MACROS

    // ========================================================================
    // Column groups
    // ========================================================================

    localparam int unsigned MainShape = main_shape();
    localparam int unsigned MainW = (Width / ShapeBits[MainShape]) * ShapeBits[MainShape];
    localparam int unsigned RestW = Width - MainW;
    localparam int unsigned RestShape = best_shape((RestW > 0) ? RestW : 1);

    logic             read_q;
    logic [Width-1:0] hold_q;
    logic [Width-1:0] macro_rd_data;

    for (genvar group = 0; group < 2; group++) begin : g_group
      localparam int unsigned GroupShape = (group == 0) ? MainShape : RestShape;
      localparam int unsigned GroupW = (group == 0) ? MainW : RestW;
      localparam int unsigned GroupLsb = (group == 0) ? 0 : MainW;

      if (GroupW > 0) begin : g_used
        localparam int unsigned MacroWords = ShapeWords[GroupShape];
        localparam int unsigned MacroBits = ShapeBits[GroupShape];
        localparam int unsigned MacroAW = $clog2(MacroWords);
        localparam int unsigned Rows = (Depth + MacroWords - 1) / MacroWords;
        localparam int unsigned Cols = (GroupW + MacroBits - 1) / MacroBits;
        localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
        localparam int unsigned PadW = Cols * MacroBits;

        logic [MacroAW-1:0]           macro_wr_addr;
        logic [MacroAW-1:0]           macro_rd_addr;
        logic [   RowW-1:0]           wr_row_sel;
        logic [   RowW-1:0]           rd_row_sel;
        logic [   RowW-1:0]           read_row_q;
        logic [   PadW-1:0]           wr_data_pad;
        logic [   PadW-1:0]           wr_mask_pad;
        logic [   Rows-1:0][PadW-1:0] row_rd_data;

        // Address split
        if (AW > MacroAW) begin : g_row_addr
          assign wr_row_sel = RowW'(wr_addr[AW-1:MacroAW]);
          assign rd_row_sel = RowW'(rd_addr[AW-1:MacroAW]);
        end else begin : g_one_row
          assign wr_row_sel = '0;
          assign rd_row_sel = '0;
        end

        assign macro_wr_addr = MacroAW'(wr_addr);
        assign macro_rd_addr = MacroAW'(rd_addr);
        assign wr_data_pad   = PadW'(wr_data[GroupLsb+:GroupW]);
        assign wr_mask_pad   = PadW'(wr_mask[GroupLsb+:GroupW]);

        // Macro tiles
        for (genvar row = 0; row < Rows; row++) begin : g_row
          logic row_wr_en;
          logic row_rd_en;

          assign row_wr_en = wr_en && (wr_row_sel == RowW'(row));
          assign row_rd_en = rd_en && (rd_row_sel == RowW'(row));

          for (genvar col = 0; col < Cols; col++) begin : g_col
            logic [MacroBits-1:0] tile_wr_data;
            logic [MacroBits-1:0] tile_wr_mask;
            logic [MacroBits-1:0] tile_rd_data;

            assign tile_wr_data = wr_data_pad[col*MacroBits+:MacroBits];
            assign tile_wr_mask = wr_mask_pad[col*MacroBits+:MacroBits];
            assign row_rd_data[row][col*MacroBits+:MacroBits] = tile_rd_data;

            case (GroupShape)
              0: begin : g_128x64
                fakeregfile_128x64 u_macro (
                    .wclk     (clk),
                    .rclk     (clk),
                    .wen_in   (row_wr_en),
                    .waddr_in (macro_wr_addr),
                    .wdata_in (tile_wr_data),
                    .wmask_in (tile_wr_mask),
                    .ren_in   (row_rd_en),
                    .raddr_in (macro_rd_addr),
                    .rdata_out(tile_rd_data)
                );
              end
              1: begin : g_64x64
                fakeregfile_64x64 u_macro (
                    .wclk     (clk),
                    .rclk     (clk),
                    .wen_in   (row_wr_en),
                    .waddr_in (macro_wr_addr),
                    .wdata_in (tile_wr_data),
                    .wmask_in (tile_wr_mask),
                    .ren_in   (row_rd_en),
                    .raddr_in (macro_rd_addr),
                    .rdata_out(tile_rd_data)
                );
              end
              default:
              begin : g_32x46
                fakeregfile_32x46 u_macro (
                    .wclk     (clk),
                    .rclk     (clk),
                    .wen_in   (row_wr_en),
                    .waddr_in (macro_wr_addr),
                    .wdata_in (tile_wr_data),
                    .wmask_in (tile_wr_mask),
                    .ren_in   (row_rd_en),
                    .raddr_in (macro_rd_addr),
                    .rdata_out(tile_rd_data)
                );
              end
            endcase
          end
        end

        // Row of the last read
        always_ff @(posedge clk) begin
          if (rd_en) begin
            read_row_q <= rd_row_sel;
          end
        end

        assign macro_rd_data[GroupLsb+:GroupW] = GroupW'(row_rd_data[read_row_q]);
      end
    end

    // ========================================================================
    // Read data hold
    // ========================================================================

    // The macro output is only defined in the cycle after a read, so the
    // last read word is kept here. read_q has no reset because the wrapper
    // has none, and it is rewritten every cycle.
    always_ff @(posedge clk) begin
      read_q <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rd_data;
      end
    end

    assign rd_data = read_q ? macro_rd_data : hold_q;

`endif
  end

endmodule
