// Bound assertions for the take pipeline of the work-queue fetch.
`include "vtr_defs.vh"

module vtr_wq_take_chk #(
    parameter CONN_W = 12
) (
    input logic clk,
    input logic rst,

    input logic              b_valid,
    input logic [CONN_W-1:0] b_conn,
    input logic              c_valid,
    input logic [CONN_W-1:0] c_conn,
    input logic              d_valid,
    input logic [CONN_W-1:0] d_conn,
    input logic              e_valid,
    input logic              answer_ready,
    input logic              fault_push,
    input logic              fault_ready,
    input logic              report_ready,
    input logic              free_push,
    input logic              free_ready,
    input logic              s_eng_valid,
    input logic              s_eng_ready
);

  // QUEUES THAT NEVER REFUSE
  a_answer_room :
  assert property (@(posedge clk) disable iff (rst) !rst && e_valid |-> answer_ready)
  else $error("%m: the answer queue refused an answer");

  a_fault_room :
  assert property (@(posedge clk) disable iff (rst) !rst && fault_push |->
      fault_ready && report_ready)
  else $error("%m: a malformed descriptor found its queue full");

  a_free_room :
  assert property (@(posedge clk) disable iff (rst) !rst && free_push |-> free_ready)
  else $error("%m: the slot of a stale activation found its queue full");

  // ONE OPERATION OF A CONNECTION IN B, C AND D
  // Each operation reads the state after the one ahead of it has written it.
  a_one_per_connection :
  assert property (@(posedge clk) disable iff (rst) !rst |->
      !(b_valid && c_valid && b_conn == c_conn) && !(b_valid && d_valid && b_conn == d_conn) &&
      !(c_valid && d_valid && c_conn == d_conn))
  else $error("%m: two operations of one connection in stages B to D");

  // The engine waits for each answer before its next answered operation,
  // and never offers an operation before the one ahead was taken.
  a_engine_holds :
  assert property (@(posedge clk) disable iff (rst) !rst && s_eng_valid && !s_eng_ready |=>
      s_eng_valid)
  else $error("%m: the engine withdrew an operation");

endmodule
