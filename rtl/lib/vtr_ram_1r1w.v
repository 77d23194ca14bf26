// Simple dual-port RAM (one write, one read) with a one-cycle read.
module vtr_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter [8*24-1:0] MACRO = "AUTO",  // AUTO, FLOP or a fakeregfile name
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived
) (
    input  wire                  clk,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata,
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata
);

  // MACRO TABLE
  // Footprints are the macro outline grown by the 2 um placement halo on
  // every side, in square microns, so the halo weighs against a field of
  // small macros. The tiling with the smallest total footprint is taken, and
  // a tie goes to the one with fewer macros.
  localparam MACRO_COUNT = 3;
  localparam FLOP_LIMIT_BITS = 4096;

  // Coverage skips the functions below because they run at elaboration
  // only.
  // verilator coverage_off
  function integer macro_depth(input integer index);
    begin
      case (index)
        0:       macro_depth = 32;
        1:       macro_depth = 64;
        2:       macro_depth = 128;
        default: macro_depth = 1;
      endcase
    end
  endfunction

  function integer macro_width(input integer index);
    begin
      case (index)
        0:       macro_width = 46;
        1, 2:    macro_width = 64;
        default: macro_width = 1;
      endcase
    end
  endfunction

  function integer macro_footprint(input integer index);
    begin
      case (index)
        0:       macro_footprint = 210;
        1:       macro_footprint = 396;
        2:       macro_footprint = 465;
        default: macro_footprint = 0;
      endcase
    end
  endfunction

  function integer macro_by_name(input [8*24-1:0] name);
    begin
      if (name == "fakeregfile_32x46") macro_by_name = 0;
      else if (name == "fakeregfile_64x64") macro_by_name = 1;
      else if (name == "fakeregfile_128x64") macro_by_name = 2;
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
      best_cost  = best_tiles * macro_footprint(0);
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        tiles = macro_tiles(index, depth, width);
        cost  = tiles * macro_footprint(index);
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

  // A read of the address written in the same cycle returns the old data in
  // both builds, as the register-file macros do. A user that needs the new
  // data forwards it.
  generate
    if (CHOICE < 0) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      // A depth that is not a power of two leaves addresses past the last
      // row. Users never send one (the bound checker asserts it on both
      // ports), and the range tests keep the netlist from reading an
      // undefined row if one came.
      if (DEPTH == (1 << ADDR_WIDTH)) begin : g_full
        always @(posedge clk) begin
          if (we) begin
            mem[waddr] <= wdata;
          end
          if (re) begin
            rdata_reg <= mem[raddr];
          end
        end
      end else begin : g_partial
        localparam [ADDR_WIDTH:0] ROW_LIMIT = DEPTH[ADDR_WIDTH:0];

        always @(posedge clk) begin
          if (we) begin
            if ({1'b0, waddr} < ROW_LIMIT) begin
              mem[waddr] <= wdata;
            end
          end
          if (re) begin
            if ({1'b0, raddr} < ROW_LIMIT) begin
              rdata_reg <= mem[raddr];
            end
          end
        end
      end

    end

`ifdef VTR_MACROS
    if (CHOICE >= 0) begin : g_macro

      // MACRO TILES
      // Rows split the depth on the upper address bits and columns split the
      // width. Each port enables only its addressed row, and the read row is
      // kept for the read mux in the next cycle.
      localparam MACRO_DEPTH = macro_depth(CHOICE);
      localparam MACRO_WIDTH = macro_width(CHOICE);
      localparam TILES_DEEP = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam TILES_WIDE = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam ROW_WIDTH = (TILES_DEEP > 1) ? $clog2(TILES_DEEP) : 1;
      localparam ROW_BITS = TILES_WIDE * MACRO_WIDTH;
      localparam ROWS_PADDED = 1 << ROW_WIDTH;  // read mux rows, a power of two

      reg  [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] waddr_wide;
      reg  [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] raddr_wide;
      wire [          MACRO_ADDR_WIDTH-1:0] macro_waddr;
      wire [          MACRO_ADDR_WIDTH-1:0] macro_raddr;
      wire [                 ROW_WIDTH-1:0] write_row;
      wire [                 ROW_WIDTH-1:0] read_row;
      reg  [                  ROW_BITS-1:0] wdata_wide;
      wire [      ROWS_PADDED*ROW_BITS-1:0] tile_rdata;
      reg  [                 ROW_WIDTH-1:0] row_select_reg;

      assign macro_waddr = waddr_wide[MACRO_ADDR_WIDTH-1:0];
      assign macro_raddr = raddr_wide[MACRO_ADDR_WIDTH-1:0];
      assign write_row   = waddr_wide[MACRO_ADDR_WIDTH+:ROW_WIDTH];
      assign read_row    = raddr_wide[MACRO_ADDR_WIDTH+:ROW_WIDTH];
      assign rdata       = tile_rdata[row_select_reg*ROW_BITS+:WIDTH];

      // Rows past the last tile read as zero, so the read mux never indexes
      // past the tiles when the depth needs a row count that is not a power of two.
      if (ROWS_PADDED > TILES_DEEP) begin : g_pad
        assign tile_rdata[ROWS_PADDED*ROW_BITS-1:TILES_DEEP*ROW_BITS] =
            {((ROWS_PADDED - TILES_DEEP) * ROW_BITS){1'b0}};
      end

      always @* begin
        waddr_wide                 = {(MACRO_ADDR_WIDTH + ROW_WIDTH) {1'b0}};
        waddr_wide[ADDR_WIDTH-1:0] = waddr;
        raddr_wide                 = {(MACRO_ADDR_WIDTH + ROW_WIDTH) {1'b0}};
        raddr_wide[ADDR_WIDTH-1:0] = raddr;
        wdata_wide                 = {ROW_BITS{1'b0}};
        wdata_wide[WIDTH-1:0]      = wdata;
      end

      always @(posedge clk) begin
        if (re) begin
          row_select_reg <= read_row;
        end
      end

      genvar row;
      genvar column;
      for (row = 0; row < TILES_DEEP; row = row + 1) begin : g_row
        wire write_enable = we && (write_row == row);
        wire read_enable = re && (read_row == row);

        for (column = 0; column < TILES_WIDE; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wdata = wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rdata;

          assign tile_rdata[row*ROW_BITS+column*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

          case (CHOICE)
            0: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .wclk     (clk),
                  .wen_in   (write_enable),
                  .waddr_in (macro_waddr),
                  .wdata_in (macro_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (read_enable),
                  .raddr_in (macro_raddr),
                  .rdata_out(macro_rdata)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .wclk     (clk),
                  .wen_in   (write_enable),
                  .waddr_in (macro_waddr),
                  .wdata_in (macro_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (read_enable),
                  .raddr_in (macro_raddr),
                  .rdata_out(macro_rdata)
              );
            end
            2: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .wclk     (clk),
                  .wen_in   (write_enable),
                  .waddr_in (macro_waddr),
                  .wdata_in (macro_wdata),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (read_enable),
                  .raddr_in (macro_raddr),
                  .rdata_out(macro_rdata)
              );
            end
          endcase
        end
      end
    end
`endif
  endgenerate

endmodule
