// 48-bit statistics counter split in two halves with a registered carry.
module vtr_csr_counter #(
    parameter INC_W = 3
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             clear,
    input  wire [INC_W-1:0] inc,
    output wire [     23:0] value_low,
    output wire [     23:0] value_high,
    output wire             carry        // not yet added to value_high
);

  reg  [23:0] low_reg;
  reg  [23:0] high_reg;
  reg         carry_reg;
  wire [24:0] low_sum = {1'b0, low_reg} + {{(25 - INC_W) {1'b0}}, inc};

  always @(posedge clk) begin
    if (rst || clear) begin
      low_reg   <= 24'd0;
      high_reg  <= 24'd0;
      carry_reg <= 1'b0;
    end else begin
      low_reg   <= low_sum[23:0];
      carry_reg <= low_sum[24];
      high_reg  <= high_reg + {23'd0, carry_reg};
    end
  end

  assign value_low  = low_reg;
  assign value_high = high_reg;
  assign carry      = carry_reg;

endmodule
