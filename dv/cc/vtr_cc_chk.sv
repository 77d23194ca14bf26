// Pipeline and stream rules of congestion control.
module vtr_cc_chk #(
    parameter CONN_W = 12,
    parameter RATE_W = 32
) (
    input logic              clk,
    input logic              rst,
    input logic              init_done,
    input logic              s_rate_valid,
    input logic              s_rate_ready,
    input logic              s_ecn_valid,
    input logic              s_ecn_ready,
    input logic              m_cap_valid,
    input logic              m_cap_ready,
    input logic [CONN_W-1:0] m_cap_conn,
    input logic [RATE_W-1:0] m_cap_rate,
    input logic              issue,
    input logic [CONN_W-1:0] issue_conn,
    input logic              p1_valid_reg,
    input logic [CONN_W-1:0] p1_conn_reg,
    input logic              p2_valid_reg,
    input logic [CONN_W-1:0] p2_conn_reg,
    input logic              p3_valid_reg,
    input logic [CONN_W-1:0] p3_conn_reg,
    input logic              p4_valid_reg,
    input logic [CONN_W-1:0] p4_conn_reg,
    input logic              cap_push,
    input logic              cap_fifo_ready
);

  // STREAMS
  vtr_handshake_chk #(
      .WIDTH(CONN_W + RATE_W)
  ) u_cap_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cap_valid),
      .ready(m_cap_ready),
      .data ({m_cap_conn, m_cap_rate})
  );

  a_no_accept_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_rate_ready && !s_ecn_ready)
  else $error("%m: command accepted before the initialization sweep finished");

  a_no_cap_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !m_cap_valid)
  else $error("%m: cap offered before the initialization sweep finished");

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (rst) (!s_ecn_ready || s_ecn_valid) && (!s_rate_ready || s_rate_valid))
  else $error("%m: ready raised on an idle command port");

  // READ-MODIFY-WRITE HAZARD
  // Each connection has at most one operation between its read and its write.
  a_one_per_connection :
  assert property (@(posedge clk) disable iff (rst)
      issue |-> !(p1_valid_reg && p1_conn_reg == issue_conn) &&
                !(p2_valid_reg && p2_conn_reg == issue_conn) &&
                !(p3_valid_reg && p3_conn_reg == issue_conn) &&
                !(p4_valid_reg && p4_conn_reg == issue_conn))
  else $error("%m: two operations on one connection overlap in the pipeline");

  // CAP QUEUE
  a_cap_never_dropped :
  assert property (@(posedge clk) disable iff (rst) cap_push |-> cap_fifo_ready)
  else $error("%m: cap pushed into a full queue");

endmodule
