// Record update pipeline invariants of the packet builder.
module vtr_tx_update_chk (
    input logic       clk,
    input logic       rst,
    input logic [3:0] credit_used_reg,
    input logic       lock_unanswered_reg,
    input logic       lock_take,
    input logic       lock_answer,
    input logic       lock_hold_reg,
    input logic       m_ctx_valid,
    input logic       write_op_needed_reg,
    input logic       write_take,
    input logic       write_leave,
    input logic       out_room,
    input logic       out_valid,
    input logic       out_pop,
    input logic [3:0] held_count_reg);

  a_credit_bounded :
  assert property (@(posedge clk) disable iff (rst) credit_used_reg <= 4'd8)
  else $error("%m: more entries between issue and hand-off than the output queue holds");

  // A writeback never waits for the output queue
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) write_leave |-> out_room)
  else $error("%m: an entry left the write stage with the output queue full");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) out_pop |-> out_valid)
  else $error("%m: output queue popped while empty");

  a_held_bounded :
  assert property (@(posedge clk) disable iff (rst) held_count_reg <= 4'd8)
  else $error("%m: more written-back packets held than the output queue holds");

  a_one_lock_unanswered :
  assert property (@(posedge clk) disable iff (rst) lock_take |->
      !lock_unanswered_reg || lock_answer)
  else $error("%m: a second lock taken while one is unanswered");

  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst) lock_answer |-> lock_unanswered_reg)
  else $error("%m: a lock answer taken with no lock unanswered");

  a_lock_held :
  assert property (@(posedge clk) disable iff (rst) lock_hold_reg |-> m_ctx_valid)
  else $error("%m: a lock offered to the store was withdrawn");

  // No request that a parked lock could hold up stands before a writeback,
  // so the store takes it after at most a few other clients' writebacks.
  int write_wait;

  always_ff @(posedge clk) begin
    if (rst) write_wait <= 0;
    else write_wait <= (write_op_needed_reg && !write_take) ? write_wait + 1 : 0;
  end

  a_writeback_bounded :
  assert property (@(posedge clk) disable iff (rst) write_wait <= 12)
  else $error("%m: a writeback waited more than twelve cycles for the store");

  c_writeback_after_lock :
  cover property (@(posedge clk) disable iff (rst) lock_take ##1 write_take);

endmodule
