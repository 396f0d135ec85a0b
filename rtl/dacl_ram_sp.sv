// ============================================================================
// dacl_ram_sp.sv : one-port RAM wrapper with read-data hold
// ============================================================================

module dacl_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

`ifdef DACL_ASAP7_MACROS
  localparam int unsigned AW = $clog2(Depth);
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacro = (Width * Depth) > FlopBits;

  // ==========================================================================
  // Macro selection
  // ==========================================================================

  localparam int unsigned Shapes = 9;
  localparam int unsigned ShapeIdxW = $clog2(Shapes);

  typedef int unsigned shape_table_t[Shapes];

  // fakeram7 shapes. Area is the LEF outline plus a 2 um halo on each side,
  // in 0.01 um2. Every macro is also charged 400 um2 for pin access and
  // placement, so that an array is not spread over dozens of small macros.
  localparam shape_table_t ShapeWords = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam shape_table_t ShapeBits = '{256, 21, 25, 28, 64, 32, 34, 256, 39};
  localparam shape_table_t ShapeArea = '{
      189230,
      14455,
      17110,
      18630,
      53043,
      56856,
      59478,
      327800,
      415070
  };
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
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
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
    logic [Width-1:0] macro_rdata;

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

        logic [MacroAW-1:0]           macro_addr;
        logic [   RowW-1:0]           row_sel;
        logic [   RowW-1:0]           read_row_q;
        logic [   PadW-1:0]           wdata_pad;
        logic [   Rows-1:0][PadW-1:0] row_rdata;

        // Address split
        if (AW > MacroAW) begin : g_row_addr
          assign row_sel = RowW'(addr[AW-1:MacroAW]);
        end else begin : g_one_row
          assign row_sel = '0;
        end

        assign macro_addr = MacroAW'(addr);
        assign wdata_pad  = PadW'(wdata[GroupLsb+:GroupW]);

        // Macro tiles
        for (genvar row = 0; row < Rows; row++) begin : g_row
          logic row_ce;

          assign row_ce = en && (row_sel == RowW'(row));

          for (genvar col = 0; col < Cols; col++) begin : g_col
            logic [MacroBits-1:0] tile_wdata;
            logic [MacroBits-1:0] tile_rdata;

            assign tile_wdata = wdata_pad[col*MacroBits+:MacroBits];
            assign row_rdata[row][col*MacroBits+:MacroBits] = tile_rdata;

            case (GroupShape)
              0: begin : g_64x256
                fakeram7_64x256 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              1: begin : g_64x21
                fakeram7_64x21 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              2: begin : g_64x25
                fakeram7_64x25 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              3: begin : g_64x28
                fakeram7_64x28 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              4: begin : g_128x64
                fakeram7_128x64 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              5: begin : g_256x32
                fakeram7_256x32 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              6: begin : g_256x34
                fakeram7_256x34 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              7: begin : g_256x256
                fakeram7_256x256 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
              default:
              begin : g_2048x39
                fakeram7_2048x39 u_macro (
                    .clk    (clk),
                    .ce_in  (row_ce),
                    .we_in  (we),
                    .addr_in(macro_addr),
                    .wd_in  (tile_wdata),
                    .rd_out (tile_rdata)
                );
              end
            endcase
          end
        end

        // Row of the last read
        always_ff @(posedge clk) begin
          if (en && !we) begin
            read_row_q <= row_sel;
          end
        end

        assign macro_rdata[GroupLsb+:GroupW] = GroupW'(row_rdata[read_row_q]);
      end
    end

    // ========================================================================
    // Read data hold
    // ========================================================================

    // The macro output is only defined in the cycle after a read, so the
    // last read word is kept here. read_q has no reset because the wrapper
    // has none, and it is rewritten every cycle.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata = read_q ? macro_rdata : hold_q;

`endif
  end

endmodule
