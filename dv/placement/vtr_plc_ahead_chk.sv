// Bound checker for the hint candidates: queue room and pages hinted once.
module vtr_plc_ahead_chk #(
    parameter int DEPTH = 4,
    parameter int PTR_W = 2,
    parameter int ACCESS_BYTES = 4096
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
    input logic [PTR_W:0] count,
    input logic [31:0]    s_buffer_length,
    input logic [47:0]    source_span_reg,
    input logic [15:0]    m_span,
    input logic           access_step,
    input logic           access_stepped_reg,
    input logic           access_fresh,
    input logic           s_access_valid,
    input logic           transmit_valid_reg,
    input logic [63:0]    transmit_vaddr_reg,
    input logic [63:0]    source_vaddr_reg_access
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
      (source_done & source_valid_reg & source_known) ==
      (source_valid_reg & source_known & {1'b1, !access_step, 1'b1}))
  else $error("%m: candidate of a page already hinted kept waiting");

  // An access moves on at most one page, and only from a fresh page
  a_step_once :
  assert property (@(posedge clk) disable iff (rst)
      access_step |-> access_fresh && source_known[1] && !access_stepped_reg && !source_done[1])
  else $error("%m: access candidate moved on twice or from a stale page");

  // TRANSMIT CANDIDATES
  // A held transmit candidate enters the access source in the first cycle
  // without an access, and names a page start.
  a_transmit_taken :
  assert property (@(posedge clk) disable iff (rst)
      transmit_valid_reg && !s_access_valid |=> source_valid_reg[1] &&
      source_vaddr_reg_access == $past(transmit_vaddr_reg))
  else $error("%m: transmit candidate held while the access source was free");

  a_transmit_page :
  assert property (@(posedge clk) disable iff (rst) transmit_valid_reg |-> transmit_vaddr_reg[11:0] == 12'd0)
  else $error("%m: transmit candidate not at a page start");

  // BYTE RANGES
  a_access_span :
  assert property (@(posedge clk) disable iff (rst)
      push && chosen == 2'd1 |-> source_span_reg[16+:16] == 16'(ACCESS_BYTES - 1))
  else $error("%m: access candidate with another span than the access bytes");

  a_buffer_span :
  assert property (@(posedge clk) disable iff (rst)
      s_buffer_valid |=> source_span_reg[0+:16] ==
      ($past(s_buffer_length) == 0 ? 16'd0 :
       $past(s_buffer_length) > 32'h10000 ? 16'hFFFF : 16'($past(s_buffer_length) - 1)))
  else $error("%m: buffer candidate does not cover its buffer");

  // COVERAGE
  c_access_step :
  cover property (@(posedge clk) disable iff (rst) access_step);
  c_buffer_two_pages :
  cover property (@(posedge clk) disable iff (rst)
      m_valid && m_ready && (17'(m_vaddr[11:0]) + 17'(m_span) >= 17'h1000) && m_span < 16'd4096);
  c_queue_full :
  cover property (@(posedge clk) disable iff (rst) count == (PTR_W + 1)'(DEPTH));
  c_buffer_replaced :
  cover property (@(posedge clk) disable iff (rst) s_buffer_valid && source_valid_reg[0] && !source_done[0]);
  c_transmit_waits :
  cover property (@(posedge clk) disable iff (rst) transmit_valid_reg && s_access_valid);
  c_two_new :
  cover property (@(posedge clk) disable iff (rst) $countones(source_new) > 1);

endmodule

bind vtr_plc_ahead vtr_plc_ahead_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W),
    .ACCESS_BYTES(ACCESS_BYTES)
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
    .count           (count),
    .s_buffer_length (s_buffer_length),
    .source_span_reg (source_span_reg),
    .m_span          (m_span),
    .access_step     (access_step),
    .access_stepped_reg(access_stepped_reg),
    .access_fresh    (access_fresh),
    .s_access_valid  (s_access_valid),
    .transmit_valid_reg(transmit_valid_reg),
    .transmit_vaddr_reg(transmit_vaddr_reg),
    .source_vaddr_reg_access(source_vaddr_reg[64+:64])
);
