// Bound checker for the hint candidates: queue room and pages hinted once.
module vtr_plc_ahead_chk #(
    parameter int DEPTH = 4,
    parameter int PTR_W = 2
) (
    input logic           clk,
    input logic           rst,
    input logic           m_valid,
    input logic           m_ready,
    input logic [63:0]    m_vaddr,
    input logic           s_buffer_valid,
    input logic [2:0]     source_valid_reg,
    input logic [2:0]     source_known,
    input logic [2:0]     source_new,
    input logic [2:0]     source_done,
    input logic [1:0]     chosen,
    input logic           push,
    input logic [PTR_W:0] count
);

  // QUEUE
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= (PTR_W + 1)'(DEPTH))
  else $error("%m: more candidates held than places");

  a_candidate_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(m_vaddr))
  else $error("%m: candidate withdrawn before it was taken");

  // CHOICE
  a_push_new :
  assert property (@(posedge clk) disable iff (rst) push |-> source_new[chosen] && !source_known[chosen])
  else $error("%m: candidate queued for a page already hinted");

  a_buffer_first :
  assert property (@(posedge clk) disable iff (rst) push && source_new[0] |-> chosen == 2'd0)
  else $error("%m: receive buffer passed over");

  a_known_dropped :
  assert property (@(posedge clk) disable iff (rst) (source_valid_reg & source_known) != 3'd0 |->
      (source_done & source_valid_reg & source_known) == (source_valid_reg & source_known))
  else $error("%m: candidate of a page already hinted kept waiting");

  // COVERAGE
  c_queue_full :
  cover property (@(posedge clk) disable iff (rst) count == (PTR_W + 1)'(DEPTH));
  c_buffer_replaced :
  cover property (@(posedge clk) disable iff (rst) s_buffer_valid && source_valid_reg[0] && !source_done[0]);
  c_two_new :
  cover property (@(posedge clk) disable iff (rst) $countones(source_new) > 1);

endmodule

bind vtr_plc_ahead vtr_plc_ahead_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_vtr_plc_ahead_chk (
    .clk             (clk),
    .rst             (rst),
    .m_valid         (m_valid),
    .m_ready         (m_ready),
    .m_vaddr         (m_vaddr),
    .s_buffer_valid  (s_buffer_valid),
    .source_valid_reg(source_valid_reg),
    .source_known    (source_known),
    .source_new      (source_new),
    .source_done     (source_done),
    .chosen          (chosen),
    .push            (push),
    .count           (count)
);
