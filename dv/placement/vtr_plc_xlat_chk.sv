// Bound checker for the translation cache: distinct tags in a set, fills and forwarded answers.
module vtr_plc_xlat_chk #(
    parameter int SETS  = 64,
    parameter int SET_W = 6,
    parameter int TAG_W = 62,
    parameter int FW    = 52
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   flush,
    input logic [     SETS*4-1:0] way_valid_reg,
    input logic                   l1_valid_reg,
    input logic [      SET_W-1:0] l1_set_reg,
    input logic [      TAG_W-1:0] l1_tag,
    input logic [         FW-1:0] l1_frame_reg,
    input logic                   fill_write,
    input logic [            3:0] fill_way,
    input logic                   hit_comb,
    input logic [         FW-1:0] frame_comb,
    input logic                   wf_valid_reg,
    input logic [      SET_W-1:0] wf_set_reg,
    input logic [TAG_W+FW-1:0]    wf_entry_reg,
    input logic                   l2_valid_reg,
    input logic                   l2_hit_reg,
    input logic [         FW-1:0] l2_frame_reg
);

  // SHADOW WAYS
  // Every write of the way RAMs is copied here, so each set can be checked
  // whole against what the cache answers.
  logic [TAG_W-1:0] shadow_tag  [SETS*4];
  logic [   FW-1:0] shadow_frame[SETS*4];

  always_ff @(posedge clk) begin
    if (fill_write) begin
      for (int w = 0; w < 4; w++) begin
        if (fill_way[w]) begin
          shadow_tag[l1_set_reg*4+w]   <= l1_tag;
          shadow_frame[l1_set_reg*4+w] <= l1_frame_reg;
        end
      end
    end
  end

  logic [3:0] present;
  logic       twin;
  logic       shadow_hit;
  logic [FW-1:0] shadow_frame_now;

  always_comb begin
    twin             = 1'b0;
    shadow_hit       = 1'b0;
    shadow_frame_now = '0;
    for (int w = 0; w < 4; w++) begin
      present[w] = way_valid_reg[l1_set_reg*4+w] && (shadow_tag[l1_set_reg*4+w] == l1_tag);
      if (present[w]) begin
        shadow_hit       = 1'b1;
        shadow_frame_now = shadow_frame[l1_set_reg*4+w];
      end
      for (int v = 0; v < w; v++) begin
        if (way_valid_reg[l1_set_reg*4+w] && way_valid_reg[l1_set_reg*4+v] &&
            shadow_tag[l1_set_reg*4+w] == shadow_tag[l1_set_reg*4+v]) begin
          twin = 1'b1;
        end
      end
    end
  end

  // DISTINCT TAGS
  a_ways_distinct :
  assert property (@(posedge clk) disable iff (rst) (l1_valid_reg || fill_write) |-> !twin)
  else $error("%m: two valid ways of set %0d hold one tag", l1_set_reg);

  // FILLS
  a_fill_rewrites :
  assert property (@(posedge clk) disable iff (rst) fill_write && (|present) |-> fill_way == present)
  else $error("%m: fill of a cached tag did not rewrite its way");

  a_fill_one_way :
  assert property (@(posedge clk) disable iff (rst) fill_write |-> $onehot(fill_way))
  else $error("%m: fill writes %b", fill_way);

  // ANSWERS
  // The ways read plus the write forward must give what the set holds now.
  a_answer_current :
  assert property (@(posedge clk) disable iff (rst)
      l1_valid_reg |-> hit_comb == shadow_hit && (!hit_comb || frame_comb == shadow_frame_now))
  else $error("%m: lookup answer differs from the set's entries");

  a_forward_frame :
  assert property (@(posedge clk) disable iff (rst)
      l1_valid_reg && wf_valid_reg && (wf_set_reg == l1_set_reg) &&
      (wf_entry_reg[FW+:TAG_W] == l1_tag) && !flush |=>
      l2_valid_reg && l2_hit_reg && l2_frame_reg == $past(wf_entry_reg[FW-1:0]))
  else $error("%m: lookup that met a fill of its page did not return the filled frame");

  // COVERAGE
  c_forward :
  cover property (@(posedge clk) disable iff (rst)
      l1_valid_reg && wf_valid_reg && (wf_set_reg == l1_set_reg) &&
      (wf_entry_reg[FW+:TAG_W] == l1_tag));

  c_fill_rewrite :
  cover property (@(posedge clk) disable iff (rst) fill_write && (|present));

endmodule

bind vtr_plc_xlat vtr_plc_xlat_chk #(
    .SETS (SETS),
    .SET_W(SET_W),
    .TAG_W(TAG_W),
    .FW   (FW)
) u_vtr_plc_xlat_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .way_valid_reg(way_valid_reg),
    .l1_valid_reg (l1_valid_reg),
    .l1_set_reg   (l1_set_reg),
    .l1_tag       ({l1_region_reg, l1_vpn_reg}),
    .l1_frame_reg (l1_frame_reg),
    .fill_write   (fill_write),
    .fill_way     (fill_way),
    .hit_comb     (hit_comb),
    .frame_comb   (frame_comb),
    .wf_valid_reg (wf_valid_reg),
    .wf_set_reg   (wf_set_reg),
    .wf_entry_reg (wf_entry_reg),
    .l2_valid_reg (l2_valid_reg),
    .l2_hit_reg   (l2_hit_reg),
    .l2_frame_reg (l2_frame_reg)
);
