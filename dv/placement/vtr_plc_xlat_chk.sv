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
    input logic                   fill_write,
    input logic [      SET_W-1:0] fill_set,
    input logic [      TAG_W-1:0] fill_tag,
    input logic [         FW-1:0] fill_frame,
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
          shadow_tag[fill_set*4+w]   <= fill_tag;
          shadow_frame[fill_set*4+w] <= fill_frame;
        end
      end
    end
  end

  function automatic logic twin_in(logic [SET_W-1:0] set);
    twin_in = 1'b0;
    for (int w = 0; w < 4; w++) begin
      for (int v = 0; v < w; v++) begin
        if (way_valid_reg[set*4+w] && way_valid_reg[set*4+v] &&
            shadow_tag[set*4+w] == shadow_tag[set*4+v]) begin
          twin_in = 1'b1;
        end
      end
    end
  endfunction

  logic [3:0] present;
  logic       shadow_hit;
  logic [FW-1:0] shadow_frame_now;

  always_comb begin
    shadow_hit       = 1'b0;
    shadow_frame_now = '0;
    for (int w = 0; w < 4; w++) begin
      present[w] = way_valid_reg[fill_set*4+w] && (shadow_tag[fill_set*4+w] == fill_tag);
      if (way_valid_reg[l1_set_reg*4+w] && (shadow_tag[l1_set_reg*4+w] == l1_tag)) begin
        shadow_hit       = 1'b1;
        shadow_frame_now = shadow_frame[l1_set_reg*4+w];
      end
    end
  end

  // DISTINCT TAGS
  a_ways_distinct :
  assert property (@(posedge clk) disable iff (rst)
      !(l1_valid_reg && twin_in(l1_set_reg)) && !(fill_write && twin_in(fill_set)))
  else $error("%m: two valid ways of a set hold one tag");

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
    .fill_write   (fill_write),
    .fill_set     (fill_set),
    .fill_tag     ({fq_region_reg, fq_vpn_reg}),
    .fill_frame   (fq_frame_reg),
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

// Bound checker for the page walker: no host read of a page it has just filled.
module vtr_plc_walk_chk #(
    parameter int TAG_W = 62
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             fill_valid,
    input logic [TAG_W-1:0] fill_tag,
    input logic             ar_valid,
    input logic             ar_ready,
    input logic [TAG_W-1:0] issue_tag
);

  // A read offered and not taken must stay up, so only its first cycle is judged
  logic ar_waited;

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_waited <= 1'b0;
    end else begin
      ar_waited <= ar_valid && !ar_ready;
    end
  end

  // LAST FOUR FILLS
  logic [TAG_W-1:0] last_tag  [4];
  logic [      3:0] last_valid;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      last_valid <= '0;
    end else if (fill_valid) begin
      last_valid <= {last_valid[2:0], 1'b1};
    end
    if (fill_valid) begin
      last_tag[0] <= fill_tag;
      for (int k = 1; k < 4; k++) begin
        last_tag[k] <= last_tag[k-1];
      end
    end
  end

  // The match is a signal rather than a function of the property, so the
  // assertion samples the list as it stood in the issue cycle.
  logic filled_lately;

  always_comb begin
    filled_lately = fill_valid && (fill_tag == issue_tag);
    for (int k = 0; k < 4; k++) begin
      if (last_valid[k] && (last_tag[k] == issue_tag)) begin
        filled_lately = 1'b1;
      end
    end
  end

  // A request for one of these pages is answered from the walker's own list
  // or by the fill's broadcast, so a host read of it is wasted.
  a_no_read_of_filled :
  assert property (@(posedge clk) disable iff (rst) ar_valid && !ar_waited |-> !filled_lately)
  else $error("%m: walk read of page %h, one of the last four filled", $sampled(issue_tag));

  c_read_after_fills :
  cover property (@(posedge clk) disable iff (rst) ar_valid && ar_ready && fill_valid);

endmodule

bind vtr_plc_walk vtr_plc_walk_chk #(
    .TAG_W(TAG_W)
) u_vtr_plc_walk_chk (
    .clk       (clk),
    .rst       (rst),
    .flush     (flush),
    .fill_valid(fill_valid),
    .fill_tag  ({fill_region, fill_vpn}),
    .ar_valid  (m_walk_ar_valid),
    .ar_ready  (m_walk_ar_ready),
    .issue_tag ({w2_region_reg, w2_vpn_reg})
);
