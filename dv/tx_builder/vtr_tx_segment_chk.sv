// Set-up pipeline invariants of the packet builder.
module vtr_tx_segment_chk #(
    parameter ENTRY_COUNT = 4
) (
    input logic       clk,
    input logic       rst,
    input logic       s_ideal_valid,
    input logic       ideal_ready,
    input logic       queue_pop,
    input logic       hazard,
    input logic [2:0] entries_used_reg,
    input logic [2:0] owner_count_reg,
    input logic       s_ctx_valid,
    input logic       m_ctx_valid,
    input logic       m_ctx_ready,
    input logic       update_ctx_valid,
    input logic       snap_ctx_valid
);

  a_ideal_room :
  assert property (@(posedge clk) disable iff (rst) s_ideal_valid |-> ideal_ready)
  else $error("%m: an ideal departure arrived with its queue full");

  a_no_pop_on_hazard :
  assert property (@(posedge clk) disable iff (rst) queue_pop |-> !hazard)
  else $error("%m: a release left the queue while its connection had a packet to write back");

  a_entries_bounded :
  assert property (@(posedge clk) disable iff (rst) entries_used_reg <= ENTRY_COUNT)
  else $error("%m: more packet entries in use than exist");

  a_owners_bounded :
  assert property (@(posedge clk) disable iff (rst) owner_count_reg <= 3'd4)
  else $error("%m: more store responses awaited than the owner queue holds");

  a_response_expected :
  assert property (@(posedge clk) disable iff (rst) s_ctx_valid |-> owner_count_reg != 3'd0)
  else $error("%m: a store response arrived with none awaited");

  a_request_held :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_valid && !m_ctx_ready |=> m_ctx_valid)
  else $error("%m: a store request was withdrawn before it was taken");

  c_both_stages_ask :
  cover property (@(posedge clk) disable iff (rst) update_ctx_valid && snap_ctx_valid);

  c_hazard_wait :
  cover property (@(posedge clk) disable iff (rst) hazard && !queue_pop);

endmodule
