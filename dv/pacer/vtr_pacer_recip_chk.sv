// Reciprocal rounding check: the Newton result is never more than three short.
module vtr_pacer_recip_chk (
    input logic               clk,
    input logic               rst,
    input logic        [14:0] valid_reg,
    input logic signed [35:0] short14_reg,
    input logic        [31:0] norm14_reg
);

  wire signed [35:0] triple = 36'(norm14_reg) * 3;

  a_three_steps :
  assert property (@(posedge clk) disable iff (rst) valid_reg[13] |-> short14_reg <= triple)
  else $error("%m: Newton result more than three units short");

endmodule
