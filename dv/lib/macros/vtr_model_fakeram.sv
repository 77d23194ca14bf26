// Behavioural model shared by the one-port fakeram7 macro models.
module vtr_model_fakeram #(
    parameter DEPTH      = 64,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  ce_in,
    input  wire                  we_in,
    input  wire [ADDR_WIDTH-1:0] addr_in,
    input  wire [     WIDTH-1:0] wd_in,
    output reg  [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // The Liberty view gives no read value for a write cycle or an idle cycle,
  // so the output goes unknown in both and a wrapper that samples it then
  // fails in simulation.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
