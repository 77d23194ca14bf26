// Store port, ring and slot invariants of the ACK frame path.
module vtr_tx_ack_chk #(
    parameter CONN_W = 12
) (
    input logic              clk,
    input logic              rst,
    input logic              m_ctx_valid,
    input logic              m_ctx_ready,
    input logic [       1:0] m_ctx_op,
    input logic [       1:0] m_ctx_rec,
    input logic [CONN_W-1:0] m_ctx_conn,
    input logic              s_ctx_valid,
    input logic              s_ctx_ready,
    input logic [       2:0] tag_count_reg,
    input logic              request_take,
    input logic              ring_full,
    input logic [       1:0] slot_busy_reg,
    input logic [       1:0] slot_done_reg,
    input logic              hand_take,
    input logic              m_valid,
    input logic              m_ready,
    input logic              m_last,
    input logic              lock_held
);

  // STORE PORT
  a_offer_held :
  assert property (@(posedge clk) disable iff (rst)
                   m_ctx_valid && !m_ctx_ready |=> m_ctx_valid && $stable(
      m_ctx_op
  ) && $stable(
      m_ctx_rec
  ) && $stable(
      m_ctx_conn
  ))
  else $error("%m: store request changed before it was taken");

  a_answers_bounded :
  assert property (@(posedge clk) disable iff (rst) tag_count_reg <= 3'd4)
  else $error("%m: more store answers outstanding than the store has credits");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst) s_ctx_valid |-> s_ctx_ready)
  else $error("%m: store answer with no request outstanding");

  // One responder lock at a time, so our own parked lock never waits for
  // our own writeback.
  a_one_lock :
  assert property (@(posedge clk) disable iff (rst)
                   m_ctx_valid && m_ctx_op == `VTR_CTX_OP_LOCK |-> !lock_held)
  else $error("%m: second responder lock while one is held");

  // RING AND SLOTS
  a_ring_room :
  assert property (@(posedge clk) disable iff (rst) request_take |-> !ring_full)
  else $error("%m: request taken into a full ring");

  a_done_busy :
  assert property (@(posedge clk) disable iff (rst) (slot_done_reg & ~slot_busy_reg) == 2'b00)
  else $error("%m: finished frame in a free slot");

  a_hand_room :
  assert property (@(posedge clk) disable iff (rst) hand_take |-> !(&slot_busy_reg))
  else $error("%m: frame handed over with both slots busy");

  // FRAME OUTPUT
  a_beat_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_last
  ))
  else $error("%m: ACK beat withdrawn before it was taken");

endmodule
