// Bound checker for vtr_ram_1r1w: a shadow array predicts every read.
module vtr_ram_1r1w_chk #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic [     WIDTH-1:0] wdata,
    input logic                  re,
    input logic [ADDR_WIDTH-1:0] raddr,
    input logic [     WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] shadow        [DEPTH];
  bit               written       [DEPTH];
  logic             started;
  logic             check_reg;
  logic             collision_reg;
  logic [WIDTH-1:0] expected_reg;

  // A macro name is checked by the checker of each bank.
  initial begin
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
    started       = 1'b0;
    check_reg     = 1'b0;
    collision_reg = 1'b0;
  end

  // The wrapper has no reset, so its ports can carry leftover flop values
  // at the first edge. Range checks start from the second edge.
  always @(posedge clk) begin
    started <= 1'b1;
  end

  // SHADOW
  // The read samples the shadow before this edge's write lands, so a read of
  // the address being written expects the old data. Reset forgets every row
  // and writes made during reset are not recorded, because the banked build
  // clears its live-value table then and may return the other bank's data.
  always @(posedge clk) begin
    check_reg     <= 1'b0;
    collision_reg <= 1'b0;
    if (rst !== 1'b0) begin
      for (int i = 0; i < DEPTH; i++) begin
        written[i] <= 1'b0;
      end
    end else begin
      if (re && !$isunknown(raddr) && 32'(raddr) < DEPTH) begin
        check_reg     <= written[raddr];
        collision_reg <= written[raddr] && we && (waddr == raddr);
        expected_reg  <= shadow[raddr];
      end
      if (we && !$isunknown(waddr) && 32'(waddr) < DEPTH) begin
        shadow[waddr]  <= wdata;
        written[waddr] <= 1'b1;
      end
    end
  end

  a_write_range :
  assert property (@(posedge clk) disable iff (!started) we |-> 32'(waddr) < DEPTH)
  else $error("%m: write address %0d beyond depth %0d", waddr, DEPTH);

  a_read_range :
  assert property (@(posedge clk) disable iff (!started) re |-> 32'(raddr) < DEPTH)
  else $error("%m: read address %0d beyond depth %0d", raddr, DEPTH);

  a_read_data :
  assert property (@(posedge clk) check_reg |-> rdata == expected_reg)
  else $error("%m: read %h, expected %h", rdata, expected_reg);

  a_read_during_write_old_data :
  assert property (@(posedge clk) collision_reg |-> rdata == expected_reg)
  else $error("%m: read during write returned %h, old data was %h", rdata, expected_reg);

  c_read_during_write :
  cover property (@(posedge clk) collision_reg);

endmodule
