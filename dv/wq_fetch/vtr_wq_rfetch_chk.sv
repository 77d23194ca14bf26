// Bound assertions for the receive ring fetch of the work-queue fetch.
`include "vtr_defs.vh"

module vtr_wq_rfetch_chk #(
    parameter COOKIES = 16,
    parameter STOP_W  = 14
) (
    input logic clk,
    input logic rst,

    input logic                       m_ar_valid,
    input logic                       m_ar_ready,
    input logic [               63:0] m_ar_addr,
    input logic [                8:0] m_ar_bytes,
    input logic [$clog2(COOKIES)-1:0] m_ar_cookie,
    input logic                       retry_push,
    input logic                       retry_ready,
    input logic                       park_push,
    input logic                       park_ready,
    input logic                       wind_push,
    input logic                       wind_ready,
    input logic                       issue,
    input logic                       order_ready,
    input logic                       m_fill_valid,
    input logic                       m_fill_ready,
    input logic [        COOKIES-1:0] ck_busy_reg,
    input logic [$clog2(COOKIES)-1:0] ck_free_index,
    input logic [         STOP_W-1:0] unpark_credit_reg,
    input logic [         STOP_W-1:0] stopped_reg,
    input logic                       own_push,
    input logic                       own_ready
);

  // HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(64 + 9 + $clog2(COOKIES))
  ) u_ar (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ar_valid),
      .ready(m_ar_ready),
      .data ({m_ar_addr, m_ar_bytes, m_ar_cookie})
  );

  // QUEUES THAT NEVER REFUSE
  a_retry_room :
  assert property (@(posedge clk) disable iff (rst) !rst && retry_push |-> retry_ready)
  else $error("%m: retry queue refused a connection");

  a_park_room :
  assert property (@(posedge clk) disable iff (rst) !rst && park_push |-> park_ready)
  else $error("%m: park queue refused a connection");

  a_wind_room :
  assert property (@(posedge clk) disable iff (rst) !rst && wind_push |-> wind_ready)
  else $error("%m: wind queue refused a refusal");

  a_own_room :
  assert property (@(posedge clk) disable iff (rst) !rst && own_push |-> own_ready)
  else $error("%m: own entry unpark refused");

  a_order_room :
  assert property (@(posedge clk) disable iff (rst) !rst && issue |-> order_ready)
  else $error("%m: read order queue refused a cookie");

  // COOKIES
  a_cookie_free :
  assert property (@(posedge clk) disable iff (rst) !rst && issue |-> !ck_busy_reg[ck_free_index])
  else $error("%m: read issued on a busy cookie");

  // UNPARK CREDIT
  // A credit is only ever held for a ring that stopped before it was earned.
  a_credit_stopped :
  assert property (@(posedge clk) disable iff (rst) !rst |-> unpark_credit_reg <= stopped_reg)
  else $error("%m: %0d unpark credits for %0d stopped rings", unpark_credit_reg, stopped_reg);

endmodule
