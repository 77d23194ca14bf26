// Bound assertions for the doorbell capture of the work-queue fetch.
module vtr_wq_doorbell_chk #(
    parameter CONN_W = 12,
    parameter ROW_W  = 8
) (
    input logic              clk,
    input logic              rst,
    input logic              s_db_valid,
    input logic              s_db_ready,
    input logic              m_valid,
    input logic              m_ready,
    input logic [CONN_W-1:0] m_conn,
    input logic              drop_valid,
    input logic              drop_out_hit,
    input logic [ ROW_W-1:0] drop_row,
    input logic              hold_valid_reg,
    input logic              hold_retire,
    input logic [ ROW_W-1:0] hold_row_reg,
    input logic              push,
    input logic              queue_space
);

  // HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_pending (
      .clk  (clk),
      .rst  (rst),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_conn)
  );

  // CAPTURE
  a_always_ready :
  assert property (@(posedge clk) disable iff (rst) !rst |-> s_db_ready)
  else $error("%m: doorbell port not ready out of reset");

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) !rst && push |-> queue_space)
  else $error("%m: connection pushed into a full queue");

  // DROP RULES
  a_drop_not_pop :
  assert property (@(posedge clk) disable iff (rst) !rst && drop_valid |-> !(m_valid && m_ready))
  else $error("%m: drop in the cycle of a pop");

  a_drop_conn_held :
  assert property (@(posedge clk) disable iff (rst) !rst && drop_valid |-> $past(
      drop_row
  ) == drop_row)
  else $error("%m: drop connection not held in the cycle before the drop");

  a_drop_single :
  assert property (@(posedge clk) disable iff (rst)
      !rst && drop_valid && !drop_out_hit && hold_valid_reg && !hold_retire |->
      hold_row_reg == drop_row)
  else $error("%m: drop while an earlier drop of another row still waits");

endmodule
