// Behavioural model shared by the fakeregfile macro models.
module vtr_model_fakeregfile #(
    parameter DEPTH      = 64,
    parameter WIDTH      = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  wclk,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [     WIDTH-1:0] wdata_in,
    input  wire [     WIDTH-1:0] wmask_in,
    input  wire                  rclk,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    output reg  [     WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // A read samples the array before a write on the same edge lands, which
  // gives old data when both clocks are one. The output is unknown after an
  // idle cycle because the Liberty view does not say it holds.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
