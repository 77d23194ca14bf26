// One-port RAM with a one-cycle read, in flops or tiled platform macros.
module vtr_ram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter [8*24-1:0] MACRO = "AUTO",  // AUTO, FLOP or a fakeram7 name
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // MACRO TABLE
  // Footprints are the macro outline grown by the 2 um placement halo on
  // every side, in square microns. Each macro is also charged MACRO_CHANNEL
  // for the routing channel along its pin edge, so a few large macros win
  // over a field of small ones. The tiling with the smallest total cost is
  // taken, and a tie goes to the one with fewer macros.
  localparam MACRO_COUNT = 9;
  localparam MACRO_CHANNEL = 200;
  localparam FLOP_LIMIT_BITS = 4096;

  // Coverage skips the functions below because they run at elaboration
  // only.
  // verilator coverage_off
  function integer macro_depth(input integer index);
    begin
      case (index)
        0, 1, 2, 3: macro_depth = 64;
        4:          macro_depth = 128;
        5, 6, 7:    macro_depth = 256;
        8:          macro_depth = 2048;
        default:    macro_depth = 1;
      endcase
    end
  endfunction

  function integer macro_width(input integer index);
    begin
      case (index)
        0:       macro_width = 21;
        1:       macro_width = 25;
        2:       macro_width = 28;
        3:       macro_width = 256;
        4:       macro_width = 64;
        5:       macro_width = 32;
        6:       macro_width = 34;
        7:       macro_width = 256;
        8:       macro_width = 39;
        default: macro_width = 1;
      endcase
    end
  endfunction

  function integer macro_footprint(input integer index);
    begin
      case (index)
        0:       macro_footprint = 145;
        1:       macro_footprint = 171;
        2:       macro_footprint = 186;
        3:       macro_footprint = 1892;
        4:       macro_footprint = 530;
        5:       macro_footprint = 569;
        6:       macro_footprint = 595;
        7:       macro_footprint = 3278;
        8:       macro_footprint = 4151;
        default: macro_footprint = 0;
      endcase
    end
  endfunction

  function integer macro_by_name(input [8*24-1:0] name);
    begin
      if (name == "fakeram7_64x21") macro_by_name = 0;
      else if (name == "fakeram7_64x25") macro_by_name = 1;
      else if (name == "fakeram7_64x28") macro_by_name = 2;
      else if (name == "fakeram7_64x256") macro_by_name = 3;
      else if (name == "fakeram7_128x64") macro_by_name = 4;
      else if (name == "fakeram7_256x32") macro_by_name = 5;
      else if (name == "fakeram7_256x34") macro_by_name = 6;
      else if (name == "fakeram7_256x256") macro_by_name = 7;
      else if (name == "fakeram7_2048x39") macro_by_name = 8;
      else macro_by_name = -1;
    end
  endfunction

  function integer macro_tiles(input integer index, input integer depth, input integer width);
    begin
      macro_tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  function integer best_macro(input integer depth, input integer width);
    integer index;
    integer tiles;
    integer cost;
    integer best_tiles;
    integer best_cost;
    begin
      best_macro = 0;
      best_tiles = macro_tiles(0, depth, width);
      best_cost  = best_tiles * (macro_footprint(0) + MACRO_CHANNEL);
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        tiles = macro_tiles(index, depth, width);
        cost  = tiles * (macro_footprint(index) + MACRO_CHANNEL);
        if ((cost < best_cost) || ((cost == best_cost) && (tiles < best_tiles))) begin
          best_macro = index;
          best_tiles = tiles;
          best_cost  = cost;
        end
      end
    end
  endfunction
  // verilator coverage_on

  // CHOICE
  // CHOICE is -1 for flops. Without VTR_MACROS every size stays in flops.
`ifdef VTR_MACROS
  localparam USE_MACROS = 1;
`else
  localparam USE_MACROS = 0;
`endif
  localparam NAMED_MACRO = macro_by_name(MACRO);
  localparam AUTO_CHOICE = (DEPTH * WIDTH > FLOP_LIMIT_BITS) ? best_macro(DEPTH, WIDTH) : -1;
  localparam CHOICE = !USE_MACROS ? -1 :
      (MACRO == "FLOP") ? -1 : (MACRO == "AUTO") ? AUTO_CHOICE : NAMED_MACRO;

  generate
    if (CHOICE < 0) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

    end

`ifdef VTR_MACROS
    if (CHOICE >= 0) begin : g_macro

      // MACRO TILES
      // Rows split the depth on the upper address bits and columns split the
      // width. Only the addressed row is enabled, and the row number is kept
      // for the read mux in the next cycle.
      localparam MACRO_DEPTH = macro_depth(CHOICE);
      localparam MACRO_WIDTH = macro_width(CHOICE);
      localparam TILES_DEEP = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam TILES_WIDE = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam ROW_WIDTH = (TILES_DEEP > 1) ? $clog2(TILES_DEEP) : 1;
      localparam ROW_BITS = TILES_WIDE * MACRO_WIDTH;
      localparam ROWS_PADDED = 1 << ROW_WIDTH;  // read mux rows, a power of two

      reg  [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] addr_wide;
      wire [          MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [                 ROW_WIDTH-1:0] row_index;
      reg  [                  ROW_BITS-1:0] wdata_wide;
      wire [      ROWS_PADDED*ROW_BITS-1:0] tile_rdata;
      reg  [                 ROW_WIDTH-1:0] row_select_reg;

      assign macro_addr = addr_wide[MACRO_ADDR_WIDTH-1:0];
      assign row_index  = addr_wide[MACRO_ADDR_WIDTH+:ROW_WIDTH];
      assign rdata      = tile_rdata[row_select_reg*ROW_BITS+:WIDTH];

      // Rows past the last tile read as zero, so the read mux never indexes
      // past the tiles when the depth needs a row count that is not a power of two.
      if (ROWS_PADDED > TILES_DEEP) begin : g_pad
        assign tile_rdata[ROWS_PADDED*ROW_BITS-1:TILES_DEEP*ROW_BITS] =
            {((ROWS_PADDED - TILES_DEEP) * ROW_BITS){1'b0}};
      end

      always @* begin
        addr_wide                 = {(MACRO_ADDR_WIDTH + ROW_WIDTH) {1'b0}};
        addr_wide[ADDR_WIDTH-1:0] = addr;
        wdata_wide                = {ROW_BITS{1'b0}};
        wdata_wide[WIDTH-1:0]     = wdata;
      end

      always @(posedge clk) begin
        if (en) begin
          row_select_reg <= row_index;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < TILES_DEEP; row = row + 1) begin : g_row
        wire row_enable = en && (row_index == row);

        for (column = 0; column < TILES_WIDE; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wdata = wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rdata;

          assign tile_rdata[row*ROW_BITS+column*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

          case (CHOICE)
            0: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            1: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            2: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            3: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            6: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            7: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
            8: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (row_enable),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (macro_wdata),
                  .rd_out (macro_rdata)
              );
            end
          endcase
        end
      end
    end
`endif
  endgenerate

endmodule
