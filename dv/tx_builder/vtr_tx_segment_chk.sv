// Set-up pipeline invariants of the packet builder.
module vtr_tx_segment_chk #(
    parameter ENTRY_COUNT = 16,
    parameter PTR_W = 5
) (
    input logic       clk,
    input logic       rst,
    input logic       s_ideal_valid,
    input logic       ideal_ready,
    input logic       queue_pop,
    input logic       hazard,
    input logic       release_direct,
    input logic       direct_hazard,
    input logic [PTR_W-1:0] entries_used_reg,
    input logic [PTR_W-1:0] alloc_ptr_reg,
    input logic [PTR_W-1:0] snapped_ptr_reg,
    input logic [PTR_W-1:0] desc_ask_ptr_reg,
    input logic [PTR_W-1:0] desc_answer_ptr_reg,
    input logic [PTR_W-1:0] sized_ptr_reg,
    input logic [PTR_W-1:0] check_ask_ptr_reg,
    input logic [PTR_W-1:0] check_answer_ptr_reg,
    input logic [PTR_W-1:0] oldest_ptr_reg,
    input logic [PTR_W-1:0] report_ptr_reg,
    input logic [PTR_W-1:0] issue_ptr,
    input logic m_desc_valid,
    input logic m_desc_ready,
    input logic s_desc_valid,
    input logic s_desc_ready,
    input logic m_txck_valid,
    input logic m_txck_ready,
    input logic s_txck_valid,
    input logic s_txck_ready,
    input logic       s_ctx_valid,
    input logic       s_ctx_ready,
    input logic       m_ctx_valid,
    input logic       m_ctx_ready,
    input logic [1:0] m_ctx_op,
    input logic       m_snap_valid,
    input logic       m_snap_ready,
    input logic       s_snap_valid,
    input logic       update_ctx_valid,
    input logic       snap_ctx_valid
);

  a_ideal_room :
  assert property (@(posedge clk) disable iff (rst) s_ideal_valid |-> ideal_ready)
  else $error("%m: an ideal departure arrived with no release waiting or its queue full");

  a_no_pop_on_hazard :
  assert property (@(posedge clk) disable iff (rst) queue_pop |-> !hazard)
  else $error("%m: a release left the queue while its connection had a packet to write back");

  a_no_direct_on_hazard :
  assert property (@(posedge clk) disable iff (rst) release_direct |-> !direct_hazard && !queue_pop)
  else $error("%m: a release went straight to an entry while its connection had a packet to write back");
  a_entries_bounded :
  assert property (@(posedge clk) disable iff (rst) entries_used_reg <= ENTRY_COUNT)
  else $error("%m: more packet entries in use than exist");

  // Each stage's pointer trails the one before it, within the entries in use
  function automatic logic behind(logic [PTR_W-1:0] later, logic [PTR_W-1:0] earlier);
    return PTR_W'(earlier - later) <= PTR_W'(ENTRY_COUNT);
  endfunction

  a_pointers_ordered :
  assert property (@(posedge clk) disable iff (rst)
      behind(oldest_ptr_reg, issue_ptr) && behind(oldest_ptr_reg, check_answer_ptr_reg) &&
      behind(oldest_ptr_reg, report_ptr_reg) && behind(issue_ptr, sized_ptr_reg) &&
      behind(report_ptr_reg, sized_ptr_reg) && behind(check_answer_ptr_reg, check_ask_ptr_reg) &&
      behind(check_ask_ptr_reg, sized_ptr_reg) && behind(sized_ptr_reg, desc_answer_ptr_reg) &&
      behind(desc_answer_ptr_reg, desc_ask_ptr_reg) && behind(desc_ask_ptr_reg, snapped_ptr_reg) &&
      behind(snapped_ptr_reg, alloc_ptr_reg) &&
      PTR_W'(alloc_ptr_reg - oldest_ptr_reg) == entries_used_reg)
  else $error("%m: packet entry pointers out of order");

  a_desc_request_held :
  assert property (@(posedge clk) disable iff (rst) m_desc_valid && !m_desc_ready |=> m_desc_valid)
  else $error("%m: a descriptor lookup was withdrawn before it was taken");

  a_desc_answer_expected :
  assert property (@(posedge clk) disable iff (rst) s_desc_valid && s_desc_ready |-> desc_answer_ptr_reg != desc_ask_ptr_reg)
  else $error("%m: a descriptor answer was taken with no lookup asked");

  a_check_request_held :
  assert property (@(posedge clk) disable iff (rst) m_txck_valid && !m_txck_ready |=> m_txck_valid)
  else $error("%m: a transmit check was withdrawn before it was taken");

  a_check_answer_expected :
  assert property (@(posedge clk) disable iff (rst) s_txck_valid && s_txck_ready |-> check_answer_ptr_reg != check_ask_ptr_reg)
  else $error("%m: a transmit check answer was taken with no check asked");

  c_lookups_overlap :
  cover property (@(posedge clk) disable iff (rst) m_desc_valid && desc_answer_ptr_reg != desc_ask_ptr_reg);

  c_checks_overlap :
  cover property (@(posedge clk) disable iff (rst) m_txck_valid && check_answer_ptr_reg != check_ask_ptr_reg);

  // Answers awaited on each store port
  int locks_awaited;
  int snaps_awaited;

  always_ff @(posedge clk) begin
    if (rst) begin
      locks_awaited <= 0;
      snaps_awaited <= 0;
    end else begin
      locks_awaited <= locks_awaited + int'(m_ctx_valid && m_ctx_ready && m_ctx_op == 2'd1) -
          int'(s_ctx_valid && s_ctx_ready);
      snaps_awaited <= snaps_awaited + int'(m_snap_valid && m_snap_ready) - int'(s_snap_valid);
    end
  end

  a_lock_answers_bounded :
  assert property (@(posedge clk) disable iff (rst) locks_awaited <= 1)
  else $error("%m: more than one lock answer awaited");

  a_response_expected :
  assert property (@(posedge clk) disable iff (rst) s_ctx_valid |-> locks_awaited != 0)
  else $error("%m: a store response arrived with none awaited");

  a_snapshot_expected :
  assert property (@(posedge clk) disable iff (rst) s_snap_valid |-> snaps_awaited != 0)
  else $error("%m: a snapshot answer arrived with none awaited");

  a_request_held :
  assert property (@(posedge clk) disable iff (rst)
      m_ctx_valid && !m_ctx_ready |=> m_ctx_valid)
  else $error("%m: a store request was withdrawn before it was taken");

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (rst)
      m_snap_valid && !m_snap_ready |=> m_snap_valid)
  else $error("%m: a snapshot was withdrawn before it was taken");

  c_both_stages_ask :
  cover property (@(posedge clk) disable iff (rst) update_ctx_valid && snap_ctx_valid);

  c_hazard_wait :
  cover property (@(posedge clk) disable iff (rst) hazard && !queue_pop);

endmodule
