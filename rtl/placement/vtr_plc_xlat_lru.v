// Pseudo least recently used way of each translation cache set.
module vtr_plc_xlat_lru #(
    parameter SETS = 64,
    parameter SET_W = (SETS > 1) ? $clog2(SETS) : 1  // derived
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [SET_W-1:0] set,
    input  wire             touch,       // the way is used
    input  wire [      3:0] touch_way,   // one-hot
    output reg  [      3:0] victim_way   // one-hot
);

  // TREE BITS
  // Bit 0 names the pair to replace next (1 for ways 2 and 3), bit 1 the way
  // within ways 0 and 1, bit 2 the way within ways 2 and 3.
  reg  [SETS*3-1:0] tree_reg;
  wire [       2:0] tree;

  assign tree = tree_reg[set*3+:3];

  always @* begin
    victim_way = 4'd0;
    if (!tree[0]) begin
      victim_way[{1'b0, tree[1]}] = 1'b1;
    end else begin
      victim_way[{1'b1, tree[2]}] = 1'b1;
    end
  end

  // UPDATE
  // A use points every tree bit on its path away from the used way.
  always @(posedge clk) begin
    if (rst) begin
      tree_reg <= {(SETS * 3) {1'b0}};
    end else if (touch) begin
      if (touch_way[0] || touch_way[1]) begin
        tree_reg[set*3+:3] <= {tree[2], touch_way[0], 1'b1};
      end else begin
        tree_reg[set*3+:3] <= {touch_way[2] && !touch_way[3], tree[1], 1'b0};
      end
    end
  end

endmodule
