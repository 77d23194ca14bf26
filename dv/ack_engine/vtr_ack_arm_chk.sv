// Queue and stale-cancel rules of the ACK engine's timer command queue.
module vtr_ack_arm_chk #(
    parameter CONN_W = 12,
    parameter DEPTH  = 4,
    parameter AW     = 2
) (
    input logic              clk,
    input logic              rst,
    input logic              s_push,
    input logic [CONN_W-1:0] s_conn,
    input logic              s_cancel,
    input logic              s_yield,
    input logic              builder_arm,
    input logic [CONN_W-1:0] builder_conn,
    input logic              m_valid,
    input logic              m_ready,
    input logic [CONN_W-1:0] m_conn,
    input logic              m_cancel,
    input logic              m_reset_backoff,
    input logic [      AW:0] count_reg,
    input logic [ DEPTH-1:0] valid_reg,
    input logic [ DEPTH-1:0] cancel_reg,
    input logic [ DEPTH-1:0] yield_reg,
    input logic [ DEPTH-1:0] superseded
);

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      !rst && s_push && count_reg == DEPTH[AW:0] |-> m_valid && m_ready)
  else $error("%m: push into a full queue");

  a_count :
  assert property (@(posedge clk) disable iff (rst)
      !rst |-> $countones(valid_reg) == int'(count_reg))
  else $error("%m: count disagrees with the entries held");

  a_valid_count :
  assert property (@(posedge clk) disable iff (rst) !rst |-> m_valid == (count_reg != '0))
  else $error("%m: head valid disagrees with the count");

  // OFFERED COMMAND
  // Only the cancel bit may change while a command waits, and only by
  // falling for a builder arm of its connection.
  a_head_stable :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_valid && !m_ready |=> m_valid && $stable(m_conn) && $stable(m_reset_backoff))
  else $error("%m: offered command changed");

  a_cancel_falls_only :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_valid && !m_ready && !m_cancel |=> !m_cancel)
  else $error("%m: offered restart turned into a cancel");

  // STALE CANCELS
  // A builder arm taken while a yielding cancel of its connection waits
  // leaves that entry a restart with backoff reset.
  a_superseded_cleared :
  assert property (@(posedge clk) disable iff (rst)
      !rst && (|superseded) && !s_push |=> (cancel_reg & $past(superseded)) == '0)
  else $error("%m: stale cancel kept after a builder arm");

  a_yield_only_cancel :
  assert property (@(posedge clk) disable iff (rst) !rst && s_push && s_yield |-> s_cancel)
  else $error("%m: yield flag on a restart");

  c_superseded : cover property (@(posedge clk) disable iff (rst) |superseded);

endmodule
