// Stream, lock and table rules of the ACK engine.
module vtr_ack_engine_chk #(
    parameter CONN_W = 12
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      init_done,
    // streams out
    input logic                      m_ackreq_valid,
    input logic                      m_ackreq_ready,
    input logic [ CONN_W+8+8+24-1:0] m_ackreq_data,
    input logic                      m_rdesc_consume_valid,
    input logic                      m_rdesc_consume_ready,
    input logic [CONN_W+8+16+32-1:0] m_rdesc_consume_data,
    input logic                      m_rwork_activate_valid,
    input logic                      m_rwork_activate_ready,
    input logic [   CONN_W+8+10-1:0] m_rwork_activate_data,
    input logic                      m_rfault_valid,
    input logic                      m_rfault_ready,
    input logic [    CONN_W+8+8-1:0] m_rfault_data,
    input logic                      m_rsack_valid,
    input logic                      m_rsack_ready,
    input logic [       CONN_W+87:0] m_rsack_data,
    input logic                      m_sdesc_retire_valid,
    input logic                      m_sdesc_retire_ready,
    input logic                      m_arm_valid,
    input logic                      m_arm_ready,
    input logic                      m_wake_valid,
    input logic                      m_wake_ready,
    input logic                      m_fault_valid,
    input logic                      m_fault_ready,
    input logic                      m_ecn_valid,
    input logic                      m_ecn_ready,
    // inputs taken
    input logic                      s_placed_ready,
    input logic                      s_dup_ready,
    input logic                      s_ack_in_ready,
    input logic                      s_expiry_ready,
    input logic                      s_nak_ready,
    // internals
    input logic [               2:0] rx_state,
    input logic [               2:0] tx_state,
    input logic                      rx_rsp_take,
    input logic                      tx_rsp_take,
    input logic                      rx_write_done,
    input logic                      tx_write_done,
    input logic                      rx_mismatch,
    input logic                      tx_mismatch,
    input logic                      pend_insert,
    input logic                      pend_full,
    input logic                      pend_remove,
    input logic                      pend_hit,
    input logic                      drain_push,
    input logic                      drain_space,
    input logic                      pend_free,
    input logic                      pend_reserve,
    // receiver lock chains
    input logic                      rx_lock_issue,
    input logic                      rx_join_issue,
    input logic                      rx_hazard,
    input logic                      rx_rsp_valid,
    input logic                      rx_rsp_ready,
    input logic                      rx_next_join,
    input logic                      rx_forward_from_a,
    input logic                      rx_forward_from_b,
    input logic                      rx_b_valid,
    input logic                      rx_b_mismatch,
    input logic                      rx_b_forward,
    input logic                      rx_b_handed,
    input logic                      rx_wb_valid,
    input logic [        CONN_W-1:0] rx_rsp_conn,
    input logic [        CONN_W-1:0] rx_wb_conn,
    // connection commands
    input logic                      s_cmd_valid,
    input logic                      s_cmd_ready,
    input logic                      m_cmd_done,
    input logic                      cmd_kill,
    input logic                      rx_quiet,
    input logic                      tx_quiet
);

  // STREAMS
  vtr_handshake_chk #(
      .WIDTH(CONN_W + 40)
  ) u_ackreq_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_ackreq_valid),
      .ready(m_ackreq_ready),
      .data (m_ackreq_data)
  );
  vtr_handshake_chk #(
      .WIDTH(CONN_W + 56)
  ) u_consume_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rdesc_consume_valid),
      .ready(m_rdesc_consume_ready),
      .data (m_rdesc_consume_data)
  );
  vtr_handshake_chk #(
      .WIDTH(CONN_W + 18)
  ) u_activate_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rwork_activate_valid),
      .ready(m_rwork_activate_ready),
      .data (m_rwork_activate_data)
  );
  vtr_handshake_chk #(
      .WIDTH(CONN_W + 88)
  ) u_rsack_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rsack_valid),
      .ready(m_rsack_ready),
      .data (m_rsack_data)
  );
  vtr_handshake_chk #(
      .WIDTH(CONN_W + 16)
  ) u_rfault_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rfault_valid),
      .ready(m_rfault_ready),
      .data (m_rfault_data)
  );

  // NOTHING BEFORE INITIALIZATION
  a_quiet_before_init :
  assert property (@(posedge clk) disable iff (rst)
      !rst && !init_done |->
      !s_placed_ready && !s_dup_ready && !s_ack_in_ready && !s_expiry_ready && !s_nak_ready)
  else $error("%m: input taken before init_done");

  // LOCK HOLD TIME
  // A lock granted at the response must be written back within 16 cycles.
  a_rx_lock_short :
  assert property (@(posedge clk) disable iff (rst)
      !rst && rx_rsp_take && !rx_mismatch |-> ##[1:16] rx_write_done)
  else $error("%m: responder lock held too long");

  a_tx_lock_short :
  assert property (@(posedge clk) disable iff (rst)
      !rst && tx_rsp_take && !tx_mismatch |-> ##[1:16] tx_write_done)
  else $error("%m: requester lock held too long");

  // RECEIVER LOCK CHAINS
  // Every responder lock of the receiver side is written back once, and a
  // connection never has two of them, however many events joined it.
  logic [(1<<CONN_W)-1:0] rx_locked;
  always_ff @(posedge clk) begin
    if (rst) rx_locked <= '0;
    else begin
      if (rx_rsp_take && !rx_mismatch) rx_locked[rx_rsp_conn] <= 1'b1;
      if (rx_write_done) rx_locked[rx_wb_conn] <= 1'b0;
    end
  end

  a_rx_lock_alone :
  assert property (@(posedge clk) disable iff (rst) !rst && rx_lock_issue |-> !rx_hazard)
  else $error("%m: responder lock issued with an event of the connection in flight");

  a_rx_lock_once :
  assert property (@(posedge clk) disable iff (rst)
      !rst && rx_rsp_take && !rx_mismatch |-> !rx_locked[rx_rsp_conn])
  else $error("%m: second responder lock of one connection");

  a_rx_writeback_held :
  assert property (@(posedge clk) disable iff (rst) !rst && rx_write_done |-> rx_locked[rx_wb_conn])
  else $error("%m: responder writeback with no lock held");

  a_rx_lock_or_join :
  assert property (@(posedge clk) disable iff (rst) !rst && rx_join_issue |-> !rx_lock_issue)
  else $error("%m: one event both locked and joined");

  a_rx_join_no_response :
  assert property (@(posedge clk) disable iff (rst) !rst && rx_next_join |-> !rx_rsp_ready)
  else $error("%m: a store response taken for a joined event");

  a_rx_forward_one :
  assert property (@(posedge clk) disable iff (rst)
      !rst && rx_forward_from_a |-> !rx_forward_from_b && !rx_rsp_take)
  else $error("%m: two records offered to stage A at once");

  a_rx_handed_no_writeback :
  assert property (@(posedge clk) disable iff (rst) !rst && rx_b_valid && rx_b_forward |-> !rx_wb_valid)
  else $error("%m: a record handed to a joined event was also written back");

  a_rx_handed_leaves :
  assert property (@(posedge clk) disable iff (rst)
      !rst && rx_b_valid && rx_b_forward |-> rx_b_handed)
  else $error("%m: a joined event did not take its record from stage B at once");

  c_rx_join : cover property (@(posedge clk) disable iff (rst) rx_join_issue);
  c_rx_forward_a : cover property (@(posedge clk) disable iff (rst) rx_forward_from_a);
  c_rx_forward_b : cover property (@(posedge clk) disable iff (rst) rx_forward_from_b);
  c_rx_join_stale :
  cover property (@(posedge clk) disable iff (rst) rx_b_valid && rx_b_forward && rx_b_mismatch);

  // TABLES
  a_pend_room :
  assert property (@(posedge clk) disable iff (rst) !rst && pend_insert |-> !pend_full)
  else $error("%m: pending table insert while full");

  a_pend_found :
  assert property (@(posedge clk) disable iff (rst) !rst && pend_remove |-> pend_hit)
  else $error("%m: pending entry removed without a match");

  a_drain_room :
  assert property (@(posedge clk) disable iff (rst) !rst && drain_push |-> drain_space)
  else $error("%m: drain queue push while full");

  // A receive fault waits for every consume and activation drained before it
  a_rfault_order :
  assert property (@(posedge clk) disable iff (rst)
      !rst && m_rfault_valid && m_rfault_ready |-> !m_rdesc_consume_valid && !m_rwork_activate_valid)
  else $error("%m: receive fault taken with a consume or activation waiting");

  // RESERVATIONS
  a_reserve_free :
  assert property (@(posedge clk) disable iff (rst) !rst && pend_reserve |-> pend_free)
  else $error("%m: pending entry reserved while none is free");

  // CONNECTION COMMANDS
  // One command at a time: done follows the clear, and nothing is taken
  // again before done.
  logic cmd_busy;
  always_ff @(posedge clk) begin
    if (rst) cmd_busy <= 1'b0;
    else if (s_cmd_valid && s_cmd_ready) cmd_busy <= 1'b1;
    else if (m_cmd_done) cmd_busy <= 1'b0;
  end

  a_cmd_done_owed :
  assert property (@(posedge clk) disable iff (rst) !rst && m_cmd_done |-> cmd_busy)
  else $error("%m: command done with no command");

  a_cmd_one :
  assert property (@(posedge clk) disable iff (rst) !rst && cmd_busy && !m_cmd_done |-> !s_cmd_ready)
  else $error("%m: second command taken before done");

  a_cmd_done_after_kill :
  assert property (@(posedge clk) disable iff (rst) !rst && cmd_kill |=> m_cmd_done)
  else $error("%m: command done did not follow the clear");

  a_cmd_kill_quiet :
  assert property (@(posedge clk) disable iff (rst) !rst && cmd_kill |-> tx_quiet)
  else $error("%m: clear while the sender side had an event in progress");

  // COVERAGE
  c_cmd : cover property (@(posedge clk) disable iff (rst) m_cmd_done);
  c_pend_insert :
  cover property (@(posedge clk) disable iff (rst) pend_insert);
  c_rx_tx_same_cycle :
  cover property (@(posedge clk) disable iff (rst) rx_write_done && tx_write_done);

endmodule
