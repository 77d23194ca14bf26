// Simple dual-port RAM (one write, one read) with a one-cycle read.
module vtr_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter [8*24-1:0] MACRO = "AUTO",  // AUTO, FLOP or a fakeram7 name
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1  // derived
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] waddr,
    input  wire [     WIDTH-1:0] wdata,
    input  wire                  re,
    input  wire [ADDR_WIDTH-1:0] raddr,
    output wire [     WIDTH-1:0] rdata
);

  // CHOICE
  // Arrays over FLOP_LIMIT_BITS, or with a macro named, are built from two
  // one-port banks. Without VTR_MACROS every size stays in flops.
  localparam FLOP_LIMIT_BITS = 4096;

`ifdef VTR_MACROS
  localparam USE_MACROS = 1;
`else
  localparam USE_MACROS = 0;
`endif
  localparam BANKED = !USE_MACROS ? 0 :
      (MACRO == "FLOP") ? 0 : (MACRO != "AUTO") ? 1 : (DEPTH * WIDTH > FLOP_LIMIT_BITS);

  // A read of the address written in the same cycle returns the old data in
  // both builds. A user that needs the new data forwards it.
  generate
    if (!BANKED) begin : g_flop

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

    if (BANKED) begin : g_banked

      // LIVE-VALUE TABLE
      // Two one-port banks each hold every row, because the register-file
      // macros do not route clean. A write goes to the bank that
      // the read of the same cycle leaves free, and the table keeps the bank of
      // each row's last write. The table is reset although the banks are
      // not, because it picks the bank of every read and write. An unknown
      // entry read in the cycle of a write would make that write's entry
      // unknown too, and a later read of a written row would return X.
      localparam ROWS = 1 << ADDR_WIDTH;
      localparam BANKS = 2;

      reg  [       ROWS-1:0] live_reg;
      reg                    read_bank_reg;
      wire                   read_bank;
      wire                   write_bank;
      wire [BANKS*WIDTH-1:0] bank_rdata;

      assign read_bank  = live_reg[raddr];
      assign write_bank = re && !read_bank;
      assign rdata      = bank_rdata[read_bank_reg*WIDTH+:WIDTH];

      always @(posedge clk) begin
        if (rst) begin
          live_reg <= {ROWS{1'b0}};
        end else if (we) begin
          live_reg[waddr] <= write_bank;
        end
        if (re) begin
          read_bank_reg <= read_bank;
        end
      end

      // BANKS
      genvar bank;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_write = we && (write_bank == bank);
        wire bank_read = re && (read_bank == bank);

        vtr_ram_1p #(
            .DEPTH(DEPTH),
            .WIDTH(WIDTH),
            .MACRO(MACRO)
        ) u_bank (
            .clk  (clk),
            .en   (bank_write || bank_read),
            .we   (bank_write),
            .addr (bank_write ? waddr : raddr),
            .wdata(wdata),
            .rdata(bank_rdata[bank*WIDTH+:WIDTH])
        );
      end
    end
  endgenerate

endmodule
