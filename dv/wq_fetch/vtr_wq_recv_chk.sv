// Bound assertions for the receive side of the work-queue fetch.
`include "vtr_defs.vh"

module vtr_wq_recv_chk #(
    parameter CONN_W = 12,
    parameter CQE_W  = 64
) (
    input logic clk,
    input logic rst,

    input logic              s_op_valid,
    input logic              s_op_ready,
    input logic [       1:0] s_op_code,
    input logic              s_consume_valid,
    input logic              s_consume_ready,
    input logic              m_look_valid,
    input logic              m_look_ready,
    input logic              m_cqe_valid,
    input logic              m_cqe_ready,
    input logic [ CQE_W-1:0] m_cqe_data,
    input logic              m_recheck_valid,
    input logic              m_recheck_ready,
    input logic [CONN_W-1:0] m_recheck_conn,
    input logic              cqe_push,
    input logic              cqe_space,
    input logic              recheck_space,
    input logic              recheck_push,
    input logic [       1:0] walk_state_reg,
    input logic              engine_busy_reg
);

  localparam [1:0] W_IDLE = 2'd0;

  // HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(CQE_W)
  ) u_cqe (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cqe_valid),
      .ready(m_cqe_ready),
      .data (m_cqe_data)
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_recheck (
      .clk  (clk),
      .rst  (rst),
      .valid(m_recheck_valid),
      .ready(m_recheck_ready),
      .data (m_recheck_conn)
  );

  // QUEUES
  a_cqe_room :
  assert property (@(posedge clk) disable iff (rst) !rst && cqe_push |-> cqe_space)
  else $error("%m: receive completion written to a full queue");

  a_recheck_room :
  assert property (@(posedge clk) disable iff (rst) !rst && recheck_push |-> recheck_space)
  else $error("%m: fetch recheck refused");

  // ORDER
  // A walk keeps consumes out, and the engine has one operation at a time.
  a_walk_alone :
  assert property (@(posedge clk) disable iff (rst) !rst && walk_state_reg != W_IDLE |->
      !s_consume_ready)
  else $error("%m: consume taken during a walk");

  a_engine_one :
  assert property (@(posedge clk) disable iff (rst) !rst && engine_busy_reg |-> !s_op_ready)
  else $error("%m: second engine operation taken before the first finished");

  a_look_hold :
  assert property (@(posedge clk) disable iff (rst) !rst && m_look_valid && !m_look_ready |=>
      m_look_valid)
  else $error("%m: lookup answer dropped before it was taken");

endmodule
