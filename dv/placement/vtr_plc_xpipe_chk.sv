// Bound checker for the translation queue: occupancy, issue order and cache answers.
module vtr_plc_xpipe_chk #(
    parameter int DEPTH = 4,
    parameter int PTR_W = 2
) (
    input logic           clk,
    input logic           rst,
    input logic           s_valid,
    input logic           s_ready,
    input logic           m_valid,
    input logic           m_ready,
    input logic           m_look_valid,
    input logic           m_look_ready,
    input logic           s_hit_valid,
    input logic           m_walk_valid,
    input logic           m_walk_ready,
    input logic [PTR_W:0] head_reg,
    input logic [PTR_W:0] tail_reg,
    input logic [PTR_W:0] issue_reg
);

  // OCCUPANCY
  logic [PTR_W:0] held;
  logic [PTR_W:0] issued;

  assign held   = tail_reg - head_reg;
  assign issued = issue_reg - head_reg;

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) held <= (PTR_W + 1)'(DEPTH))
  else $error("%m: more accesses held than slots");

  a_issue_inside :
  assert property (@(posedge clk) disable iff (rst) issued <= held)
  else $error("%m: lookup issue pointer outside the held accesses");

  // HANDSHAKES
  a_result_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid)
  else $error("%m: result withdrawn before it was taken");

  // Lookup and walk requests may be withdrawn before their grant, when a walk
  // broadcast completes the page or its access leaves. The cache and walker
  // arbiters keep no state between cycles, so that is allowed.

  // Every granted lookup is answered exactly two cycles later, and no answer
  // comes without one.
  a_answer_follows :
  assert property (@(posedge clk) disable iff (rst)
                   m_look_valid && m_look_ready |-> ##2 s_hit_valid)
  else $error("%m: lookup not answered two cycles after its grant");

  a_answer_asked :
  assert property (@(posedge clk) disable iff (rst) s_hit_valid |-> $past(
      m_look_valid && m_look_ready, 2
  ))
  else $error("%m: cache answer without a lookup");

  // COVERAGE
  c_full :
  cover property (@(posedge clk) disable iff (rst) s_valid && !s_ready);
  c_walk :
  cover property (@(posedge clk) disable iff (rst) m_walk_valid && m_walk_ready);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst) m_valid && m_ready ##1 m_valid && m_ready);

endmodule

bind vtr_plc_xpipe vtr_plc_xpipe_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_vtr_plc_xpipe_chk (
    .clk         (clk),
    .rst         (rst),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_look_valid(m_look_valid),
    .m_look_ready(m_look_ready),
    .s_hit_valid (s_hit_valid),
    .m_walk_valid(m_walk_valid),
    .m_walk_ready(m_walk_ready),
    .head_reg    (head_reg),
    .tail_reg    (tail_reg),
    .issue_reg   (issue_reg)
);
