// One platform macro between input and output registers, for layout trials.
module vtr_macro_harness #(
    parameter MACRO_TYPE = 0,  // 0 to 8 fakeram7, 9 to 11 fakeregfile
    parameter DEPTH = (MACRO_TYPE == 9) ? 32 :
        ((MACRO_TYPE <= 3) || (MACRO_TYPE == 10)) ? 64 :
        ((MACRO_TYPE == 4) || (MACRO_TYPE == 11)) ? 128 :
        (MACRO_TYPE <= 7) ? 256 : 2048,  // derived
    parameter WIDTH = (MACRO_TYPE == 0) ? 21 :
        (MACRO_TYPE == 1) ? 25 :
        (MACRO_TYPE == 2) ? 28 :
        ((MACRO_TYPE == 3) || (MACRO_TYPE == 7)) ? 256 :
        (MACRO_TYPE == 5) ? 32 :
        (MACRO_TYPE == 6) ? 34 :
        (MACRO_TYPE == 8) ? 39 :
        (MACRO_TYPE == 9) ? 46 : 64,  // derived
    parameter ADDR_WIDTH = $clog2(DEPTH)  // derived
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [ADDR_WIDTH-1:0] raddr,
    input  wire [     WIDTH-1:0] wdata,
    output wire [     WIDTH-1:0] rdata
);

  // REGISTERS
  reg                   en_reg;
  reg                   we_reg;
  reg  [ADDR_WIDTH-1:0] addr_reg;
  reg  [ADDR_WIDTH-1:0] raddr_reg;
  reg  [     WIDTH-1:0] wdata_reg;
  reg  [     WIDTH-1:0] rdata_reg;

  wire [     WIDTH-1:0] macro_rdata;

  assign rdata = rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      en_reg <= 1'b0;
      we_reg <= 1'b0;
    end else begin
      en_reg <= en;
      we_reg <= we;
    end
  end

  always @(posedge clk) begin
    addr_reg  <= addr;
    raddr_reg <= raddr;
    wdata_reg <= wdata;
    rdata_reg <= macro_rdata;
  end

  // MACRO
  generate
    case (MACRO_TYPE)
      0: begin : g_fakeram7_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      1: begin : g_fakeram7_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      2: begin : g_fakeram7_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      3: begin : g_fakeram7_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      4: begin : g_fakeram7_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      5: begin : g_fakeram7_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      6: begin : g_fakeram7_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      7: begin : g_fakeram7_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      8: begin : g_fakeram7_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en_reg),
            .we_in  (we_reg),
            .addr_in(addr_reg),
            .wd_in  (wdata_reg),
            .rd_out (macro_rdata)
        );
      end
      9: begin : g_fakeregfile_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (en_reg && we_reg),
            .waddr_in (addr_reg),
            .wdata_in (wdata_reg),
            .wmask_in ({WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (en_reg),
            .raddr_in (raddr_reg),
            .rdata_out(macro_rdata)
        );
      end
      10: begin : g_fakeregfile_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (en_reg && we_reg),
            .waddr_in (addr_reg),
            .wdata_in (wdata_reg),
            .wmask_in ({WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (en_reg),
            .raddr_in (raddr_reg),
            .rdata_out(macro_rdata)
        );
      end
      11: begin : g_fakeregfile_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (en_reg && we_reg),
            .waddr_in (addr_reg),
            .wdata_in (wdata_reg),
            .wmask_in ({WIDTH{1'b1}}),
            .rclk     (clk),
            .ren_in   (en_reg),
            .raddr_in (raddr_reg),
            .rdata_out(macro_rdata)
        );
      end
    endcase
  endgenerate

endmodule
