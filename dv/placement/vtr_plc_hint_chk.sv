// Bound checker for the hint path: answer tags, walk queue room and deregister drops.
module vtr_plc_hint_chk #(
    parameter int WALK_DEPTH = 4,
    parameter int PTR_W = 2
) (
    input logic           clk,
    input logic           rst,
    input logic           m_look_valid,
    input logic           m_look_ready,
    input logic [9:0]     m_look_region,
    input logic [51:0]    m_look_vpn,
    input logic           s_hit_valid,
    input logic           m_walk_valid,
    input logic           m_walk_ready,
    input logic [9:0]     m_walk_region,
    input logic [51:0]    m_walk_vpn,
    input logic           dereg_active,
    input logic [9:0]     dereg_region,
    input logic           tag1_valid_reg,
    input logic           tag2_valid_reg,
    input logic           miss,
    input logic [PTR_W:0] walk_count,
    input logic           window_valid_reg,
    input logic [1:0]     window_step_reg,
    input logic [1:0]     window_last_reg,
    input logic [1:0]     window_bytes_reg,
    input logic           check_valid_reg,
    input logic [1:0]     check_bytes_step,
    input logic [1:0]     check_region_step
);

  // CACHE ANSWERS
  a_answer_tagged :
  assert property (@(posedge clk) disable iff (rst) s_hit_valid == tag2_valid_reg)
  else $error("%m: cache answer without its lookup two cycles before");

  // WALK QUEUE
  // Every unanswered lookup holds a place, so a miss always finds one.
  a_walk_bound :
  assert property (@(posedge clk) disable iff (rst)
      walk_count + (PTR_W + 1)'(tag1_valid_reg) + (PTR_W + 1)'(tag2_valid_reg) <=
      (PTR_W + 1)'(WALK_DEPTH))
  else $error("%m: walk queue and lookups in flight exceed its places");

  a_miss_room :
  assert property (@(posedge clk) disable iff (rst) miss |-> walk_count < (PTR_W + 1)'(WALK_DEPTH))
  else $error("%m: miss pushed into a full walk queue");

  // WINDOW
  a_step_inside :
  assert property (@(posedge clk) disable iff (rst)
      window_valid_reg |-> window_step_reg <= window_last_reg && window_step_reg <= window_bytes_reg)
  else $error("%m: lookup past the last page of the window");

  // DEREGISTER
  // Work of the region is dropped one cycle into the command, and the walker
  // refuses a walk of it in that cycle.
  a_look_not_dereg :
  assert property (@(posedge clk) disable iff (rst)
      dereg_active && $past(dereg_active) && $stable(dereg_region) |->
      !(m_look_valid && m_look_region == dereg_region))
  else $error("%m: lookup of a region under deregister");

  a_walk_not_dereg :
  assert property (@(posedge clk) disable iff (rst)
      dereg_active && $past(dereg_active) && $stable(dereg_region) |->
      !(m_walk_valid && m_walk_region == dereg_region))
  else $error("%m: walk of a region under deregister");

  // HANDSHAKES
  a_look_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_look_valid && !m_look_ready && !dereg_active |=> m_look_valid && $stable(m_look_vpn))
  else $error("%m: hint lookup withdrawn before it was taken");

  a_walk_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_walk_valid && !m_walk_ready && !dereg_active |=> m_walk_valid && $stable(m_walk_vpn))
  else $error("%m: hint walk withdrawn before it was taken");

  // COVERAGE
  c_window_back_to_back :
  cover property (@(posedge clk) disable iff (rst)
      m_look_valid && m_look_ready ##1 m_look_valid && m_look_ready ##1 m_look_valid && m_look_ready);
  c_walk_queue_full :
  cover property (@(posedge clk) disable iff (rst) walk_count == (PTR_W + 1)'(WALK_DEPTH));
  c_window_one_page :
  cover property (@(posedge clk) disable iff (rst) check_valid_reg && check_bytes_step == 2'd0);
  c_window_bytes_cut :
  cover property (@(posedge clk) disable iff (rst)
      check_valid_reg && check_bytes_step < check_region_step && check_bytes_step != 2'd0);
  c_walk :
  cover property (@(posedge clk) disable iff (rst) m_walk_valid && m_walk_ready);

endmodule

bind vtr_plc_hint vtr_plc_hint_chk #(
    .WALK_DEPTH(WALK_DEPTH),
    .PTR_W     (PTR_W)
) u_vtr_plc_hint_chk (
    .clk             (clk),
    .rst             (rst),
    .m_look_valid    (m_look_valid),
    .m_look_ready    (m_look_ready),
    .m_look_region   (m_look_region),
    .m_look_vpn      (m_look_vpn),
    .s_hit_valid     (s_hit_valid),
    .m_walk_valid    (m_walk_valid),
    .m_walk_ready    (m_walk_ready),
    .m_walk_region   (m_walk_region),
    .m_walk_vpn      (m_walk_vpn),
    .dereg_active    (dereg_active),
    .dereg_region    (dereg_region),
    .tag1_valid_reg  (tag1_valid_reg),
    .tag2_valid_reg  (tag2_valid_reg),
    .miss            (miss),
    .walk_count      (walk_count),
    .window_valid_reg(window_valid_reg),
    .window_step_reg (window_step_reg),
    .window_last_reg (window_last_reg),
    .window_bytes_reg(window_bytes_reg),
    .check_valid_reg (check_valid_reg),
    .check_bytes_step(check_bytes_step),
    .check_region_step(check_region_step)
);
