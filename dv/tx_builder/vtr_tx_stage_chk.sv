// Staging and read engine invariants of the packet builder.
module vtr_tx_stage_chk #(
    parameter STAGING_BEATS = 768,
    parameter SLOT_COUNT    = 32,
    parameter COOKIE_COUNT  = 128,
    parameter SLOT_W        = 5,
    parameter STAGE_AW      = 10,
    parameter COOKIE_W      = 7
) (
    input logic                    clk,
    input logic                    rst,
    input logic [      STAGE_AW:0] free_beats_reg,
    input logic [        SLOT_W:0] slots_used_reg,
    input logic [COOKIE_COUNT-1:0] cookie_busy_reg,
    input logic                    issue,
    input logic [    COOKIE_W-1:0] free_cookie,
    input logic                    s_r_valid,
    input logic [             7:0] s_r_cookie,
    input logic                    s_free_valid,
    input logic [      SLOT_W-1:0] s_free_slot,
    input logic [  SLOT_COUNT-1:0] slot_valid_reg,
    input logic [  SLOT_COUNT-1:0] slot_summed_reg,
    input logic                    accept,
    input logic [      SLOT_W-1:0] alloc_slot_reg,
    input logic                    send_rd_valid,
    input logic                    sum_rd_valid,
    input logic [    STAGE_AW-1:0] send_rd_addr,
    input logic [    STAGE_AW-1:0] sum_rd_addr
);

  a_space_bounded :
  assert property (@(posedge clk) disable iff (rst) free_beats_reg <= STAGING_BEATS)
  else $error("%m: staging space count above the buffer size");

  a_slots_bounded :
  assert property (@(posedge clk) disable iff (rst) slots_used_reg <= SLOT_COUNT)
  else $error("%m: more slots in use than exist");

  a_cookie_free_on_issue :
  assert property (@(posedge clk) disable iff (rst) issue |-> !cookie_busy_reg[free_cookie])
  else $error("%m: payload read issued on a busy cookie");

  a_read_data_known_cookie :
  assert property (@(posedge clk) disable iff (rst)
      s_r_valid |-> s_r_cookie < COOKIE_COUNT && cookie_busy_reg[s_r_cookie[COOKIE_W-1:0]])
  else $error("%m: read data for a cookie not in flight");

  a_free_summed_slot :
  assert property (@(posedge clk) disable iff (rst)
      s_free_valid |-> slot_valid_reg[s_free_slot] && slot_summed_reg[s_free_slot])
  else $error("%m: freed a slot that was not sent");

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (rst) accept |-> !slot_valid_reg[alloc_slot_reg])
  else $error("%m: allocated a slot in use");

  a_read_in_range :
  assert property (@(posedge clk) disable iff (rst)
      (send_rd_valid |-> send_rd_addr < STAGING_BEATS) and
      (sum_rd_valid |-> sum_rd_addr < STAGING_BEATS))
  else $error("%m: staging read out of range");

endmodule
