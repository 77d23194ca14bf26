// Pseudo least recently used way of each translation cache set.
module vtr_plc_xlat_lru #(
    parameter SETS  = 64,
    parameter SET_W = (SETS > 1) ? $clog2(SETS) : 1  // derived
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             fill,
    input  wire [SET_W-1:0] fill_set,
    input  wire [      3:0] fill_way,   // one-hot
    input  wire             hit,
    input  wire [SET_W-1:0] hit_set,
    input  wire [      3:0] hit_way,    // one-hot
    output reg  [      3:0] victim_way  // one-hot, of fill_set
);

  // TREE BITS
  // Bit 0 names the pair to replace next (1 for ways 2 and 3), bit 1 the way
  // within ways 0 and 1, bit 2 the way within ways 2 and 3.
  reg  [SETS*3-1:0] tree_reg;
  wire [       2:0] fill_tree;
  wire [       2:0] hit_tree;

  assign fill_tree = tree_reg[fill_set*3+:3];
  assign hit_tree  = tree_reg[hit_set*3+:3];

  always @* begin
    victim_way = 4'd0;
    if (!fill_tree[0]) begin
      victim_way[{1'b0, fill_tree[1]}] = 1'b1;
    end else begin
      victim_way[{1'b1, fill_tree[2]}] = 1'b1;
    end
  end

  // A use points every tree bit on its path away from the used way.
  function [2:0] used(input [2:0] tree, input [3:0] way);
    if (way[0] || way[1]) begin
      used = {tree[2], way[0], 1'b1};
    end else begin
      used = {way[2] && !way[3], tree[1], 1'b0};
    end
  endfunction

  // UPDATE
  // A fill of the set that a hit also uses in the same cycle wins.
  always @(posedge clk) begin
    if (rst) begin
      tree_reg <= {(SETS * 3) {1'b0}};
    end else begin
      if (hit && !(fill && (fill_set == hit_set))) begin
        tree_reg[hit_set*3+:3] <= used(hit_tree, hit_way);
      end
      if (fill) begin
        tree_reg[fill_set*3+:3] <= used(fill_tree, fill_way);
      end
    end
  end

endmodule
