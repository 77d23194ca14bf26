// Bound checker for vtr_ram_1p: a shadow array predicts every read.
module vtr_ram_1p_chk #(
    parameter            DEPTH       = 256,
    parameter            WIDTH       = 32,
    parameter [8*24-1:0] MACRO       = "AUTO",
    parameter            NAMED_MACRO = -1,
    parameter            ADDR_WIDTH  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic [     WIDTH-1:0] wdata,
    input logic [     WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] shadow       [DEPTH];
  bit               written      [DEPTH];
  logic             started;
  logic             check_reg;
  logic [WIDTH-1:0] expected_reg;

  initial begin
    a_macro_name :
    assert (MACRO == "AUTO" || MACRO == "FLOP" || NAMED_MACRO >= 0)
    else $error("%m: unknown macro name %0s", MACRO);
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    started   = 1'b0;
    check_reg = 1'b0;
  end

  // The wrapper has no reset, so its ports can carry leftover flop values
  // at the first edge. Range checks start from the second edge.
  always @(posedge clk) begin
    started <= 1'b1;
  end

  // SHADOW
  always @(posedge clk) begin
    check_reg <= 1'b0;
    if (en && !$isunknown(addr) && 32'(addr) < DEPTH) begin
      if (we) begin
        shadow[addr]  <= wdata;
        written[addr] <= 1'b1;
      end else begin
        check_reg    <= written[addr];
        expected_reg <= shadow[addr];
      end
    end
  end

  a_address_range :
  assert property (@(posedge clk) disable iff (!started) en |-> 32'(addr) < DEPTH)
  else $error("%m: address %0d beyond depth %0d", addr, DEPTH);

  a_read_data :
  assert property (@(posedge clk) check_reg |-> rdata == expected_reg)
  else $error("%m: read %h, expected %h", rdata, expected_reg);

endmodule
