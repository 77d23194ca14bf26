// Bound assertions for the wake-up queue of the work-queue fetch.
`include "vtr_defs.vh"

module vtr_wq_wake_chk #(
    parameter CONN_W = 12
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_ready,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [     CONN_W-1:0] m_conn,
    input logic [`VTR_WAKE_W-1:0] m_cause,
    input logic                   push,
    input logic                   queue_space
);

  // HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(CONN_W + `VTR_WAKE_W)
  ) u_out (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data ({m_conn, m_cause})
  );

  // CAPTURE
  a_always_ready :
  assert property (@(posedge clk) disable iff (rst) !rst |-> s_ready)
  else $error("%m: wake-up port not ready out of reset");

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) !rst && push |-> queue_space)
  else $error("%m: connection pushed into a full queue");

endmodule
