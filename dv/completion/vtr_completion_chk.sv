// Handshake, queue and ordering rules of the completion unit.
module vtr_completion_chk (
    input logic clk,
    input logic rst,
    input logic init_done,

    input logic issue,
    input logic s1_valid_reg,
    input logic cqe_push,
    input logic cqe_fifo_ready,
    input logic msix_push,
    input logic msix_fifo_ready,
    input logic host_error_push,
    input logic host_error_ready,
    input logic event_push,
    input logic event_ready,
    input logic msix_read,
    input logic msix_due,
    input logic msix_raise,
    input logic vector_write,

    input logic         m_cqe_aw_valid,
    input logic         m_cqe_aw_ready,
    input logic [ 63:0] m_cqe_aw_addr,
    input logic         m_cqe_w_valid,
    input logic         m_cqe_w_ready,
    input logic [511:0] m_cqe_w_data,
    input logic [ 63:0] m_cqe_w_strb,
    input logic         m_msix_aw_valid,
    input logic         m_msix_aw_ready,
    input logic [ 63:0] m_msix_aw_addr,
    input logic         m_msix_w_valid,
    input logic         m_msix_w_ready,
    input logic [511:0] m_msix_w_data,
    input logic [ 63:0] m_msix_w_strb,
    input logic         m_cq_event_valid,
    input logic         m_cq_event_ready,
    input logic [ 17:0] m_cq_event_data
);

  // OUTPUT HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(64)
  ) u_cqe_aw (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cqe_aw_valid),
      .ready(m_cqe_aw_ready),
      .data (m_cqe_aw_addr)
  );

  vtr_handshake_chk #(
      .WIDTH(512 + 64)
  ) u_cqe_w (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cqe_w_valid),
      .ready(m_cqe_w_ready),
      .data ({m_cqe_w_data, m_cqe_w_strb})
  );

  vtr_handshake_chk #(
      .WIDTH(64)
  ) u_msix_aw (
      .clk  (clk),
      .rst  (rst),
      .valid(m_msix_aw_valid),
      .ready(m_msix_aw_ready),
      .data (m_msix_aw_addr)
  );

  vtr_handshake_chk #(
      .WIDTH(512 + 64)
  ) u_msix_w (
      .clk  (clk),
      .rst  (rst),
      .valid(m_msix_w_valid),
      .ready(m_msix_w_ready),
      .data ({m_msix_w_data, m_msix_w_strb})
  );

  vtr_handshake_chk #(
      .WIDTH(18)
  ) u_cq_event (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cq_event_valid),
      .ready(m_cq_event_ready),
      .data (m_cq_event_data)
  );

  // PIPELINE
  a_no_work_before_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !issue)
  else $error("%m: an operation was issued during the sweep");

  // Forwarding covers one earlier write, so two operations may never be one
  // cycle apart.
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (rst) !rst && issue |=> !issue)
  else $error("%m: operations issued in consecutive cycles");

  a_issue_s1_empty :
  assert property (@(posedge clk) disable iff (rst) issue |-> !s1_valid_reg)
  else $error("%m: issue while stage 1 is busy");

  // QUEUES NEVER REFUSE
  a_cqe_room :
  assert property (@(posedge clk) disable iff (rst) cqe_push |-> cqe_fifo_ready)
  else $error("%m: a CQE was pushed into a full queue");

  a_msix_room :
  assert property (@(posedge clk) disable iff (rst) msix_push |-> msix_fifo_ready)
  else $error("%m: a message was pushed into a full queue");

  a_host_error_room :
  assert property (@(posedge clk) disable iff (rst) host_error_push |-> host_error_ready)
  else $error("%m: a host error was pushed into a full queue");

  a_event_room :
  assert property (@(posedge clk) disable iff (rst) event_push |-> event_ready)
  else $error("%m: a CQ event was pushed into a full queue");

  // A message is read from the vector table only once its CQEs are answered
  a_message_after_b :
  assert property (@(posedge clk) disable iff (rst) msix_read |-> msix_due)
  else $error("%m: a message left before the B responses of its CQEs");

  // The pending bit update assumes a raise and a vector set never meet
  a_raise_not_with_set :
  assert property (@(posedge clk) disable iff (rst) !(msix_raise && vector_write))
  else $error("%m: a message was raised in the cycle of a vector set");

  // SHAPE
  a_cqe_strobes :
  assert property (@(posedge clk) disable iff (rst) m_cqe_w_valid |->
      (m_cqe_w_strb == {32'hFFFF_FFFF, 32'd0}) || (m_cqe_w_strb == {32'd0, 32'hFFFF_FFFF}))
  else $error("%m: CQE strobes %h are not one 32-byte half", m_cqe_w_strb);

  a_msix_strobes :
  assert property (@(posedge clk) disable iff (rst) m_msix_w_valid |-> $countones(
      m_msix_w_strb
  ) == 4)
  else $error("%m: message strobes %h are not one 4-byte word", m_msix_w_strb);

endmodule
