// Wheel invariants of the retransmission timers.
module vtr_rto_timer_chk #(
    parameter CONN_COUNT = 4096,
    parameter NEAR_SLOTS = 2048,
    parameter FAR_SLOTS  = 1024,
    parameter CONN_W     = 12,
    parameter TICK_W     = 21,
    parameter SLOT_W     = 12
) (
    input logic              clk,
    input logic              rst,
    input logic              init_done,
    input logic              s_arm_valid,
    input logic              s_arm_ready,
    input logic              s_setup_valid,
    input logic              s_setup_ready,
    input logic              m_expiry_valid,
    input logic              m_expiry_ready,
    input logic [CONN_W-1:0] m_expiry_conn,
    input logic [       2:0] engine_reg,
    input logic [       2:0] op_reg,
    input logic [CONN_W-1:0] entry_reg,
    input logic              tick_step,
    input logic              period_step,
    input logic              splice_pending_reg,
    input logic              cascade_pending_reg,
    input logic [TICK_W-1:0] now_reg,
    input logic [TICK_W-1:0] spliced_tick_reg,
    input logic [SLOT_W-1:0] slot_reg,
    input logic [TICK_W-1:0] placed_deadline,
    input logic [       1:0] entry_state,
    input logic              entry_queued,
    input logic              entry_probe,
    input logic              placed_near,
    input logic [  CONN_W:0] prev_rdata,
    input logic [  CONN_W:0] expiry_head_reg,
    input logic [  CONN_W:0] expiry_tail_reg,
    input logic              p1_valid_reg,
    input logic [CONN_W-1:0] p1_entry_reg,
    input logic              p2_valid_reg,
    input logic              p2_probe_reg,
    input logic [TICK_W-1:0] stream_deadline,
    input logic              stream_near,
    input logic [SLOT_W-1:0] stream_slot,
    input logic              out_push,
    input logic              out_push_ready
);

  localparam NEAR_W = $clog2(NEAR_SLOTS);
  localparam FAR_W = $clog2(FAR_SLOTS);
  localparam FAR_LO = NEAR_W - 1;

  localparam [2:0] ENG_UNLINK = 3'd2;
  localparam [2:0] ENG_PLACE = 3'd3;
  localparam [2:0] ENG_LINK = 3'd4;
  localparam [2:0] ENG_STREAM = 3'd7;
  localparam [2:0] OP_ARM = 3'd0;
  localparam [2:0] OP_CASCADE = 3'd5;
  localparam [1:0] STATE_FAR = 2'd3;

  logic [    TICK_W-1:0] near_lead;
  logic [     FAR_W-1:0] far_lead;
  logic                  near_link;
  logic                  far_link;
  logic                  far_place;
  logic                  pop_step;
  logic                  arm_step;
  logic                  cascade_step;
  logic                  stream_place;
  logic [    TICK_W-1:0] stream_near_lead;
  logic [     FAR_W-1:0] stream_far_lead;
  logic [CONN_COUNT-1:0] popped;

  assign near_link = (engine_reg == ENG_LINK) && (slot_reg < NEAR_SLOTS);
  assign far_link = (engine_reg == ENG_LINK) && (slot_reg >= NEAR_SLOTS);
  assign far_place = (engine_reg == ENG_PLACE) && !placed_near;
  assign near_lead = placed_deadline - spliced_tick_reg;
  assign far_lead = placed_deadline[TICK_W-2:FAR_LO] - now_reg[TICK_W-2:FAR_LO];
  assign pop_step = (engine_reg == ENG_STREAM) && p1_valid_reg;
  assign stream_place = (engine_reg == ENG_STREAM) && p2_valid_reg && p2_probe_reg;
  assign stream_near_lead = stream_deadline - spliced_tick_reg;
  assign stream_far_lead = stream_deadline[TICK_W-2:FAR_LO] - now_reg[TICK_W-2:FAR_LO];
  assign arm_step = (engine_reg == ENG_UNLINK) && (op_reg == OP_ARM);
  assign cascade_step = (engine_reg == ENG_UNLINK) && (op_reg == OP_CASCADE);

  // Commands taken on one port while the other port waited
  logic arm_passed_setup;
  logic setup_passed_arm;

  always_ff @(posedge clk) begin
    if (rst) begin
      arm_passed_setup <= 1'b0;
      setup_passed_arm <= 1'b0;
    end else begin
      if (s_setup_valid && s_setup_ready) arm_passed_setup <= 1'b0;
      else if (s_arm_valid && s_arm_ready && s_setup_valid) arm_passed_setup <= 1'b1;
      if (s_arm_valid && s_arm_ready) setup_passed_arm <= 1'b0;
      else if (s_setup_valid && s_setup_ready && s_arm_valid) setup_passed_arm <= 1'b1;
    end
  end

  // Armings popped and not yet rearmed. A probe leaves its arming running.
  always_ff @(posedge clk) begin
    if (rst) begin
      popped <= '0;
    end else begin
      if (pop_step && !entry_probe) popped[p1_entry_reg] <= 1'b1;
      if (arm_step) popped[entry_reg] <= 1'b0;
    end
  end

  // STREAMS
  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_expiry_chk (
      .clk  (clk),
      .rst  (rst),
      .valid(m_expiry_valid),
      .ready(m_expiry_ready),
      .data (m_expiry_conn)
  );

  a_no_accept_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_arm_ready && !s_setup_ready)
  else $error("%m: command accepted before the initialization sweep finished");

  // Initialization done is shown only once the sweep has cleared the wheel.
  a_init_after_sweep :
  assert property (@(posedge clk) disable iff (rst) init_done |-> engine_reg != 3'd0)
  else $error("%m: initialization done shown while the sweep still runs");

  a_no_expiry_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !m_expiry_valid)
  else $error("%m: expiry offered before the initialization sweep finished");

  // The two command ports take turns when both wait.
  a_ports_alternate :
  assert property (@(posedge clk) disable iff (rst)
      !(s_arm_valid && s_arm_ready && s_setup_valid && arm_passed_setup) &&
      !(s_setup_valid && s_setup_ready && s_arm_valid && setup_passed_arm))
  else $error("%m: one command port was served twice while the other waited");

  // WHEEL TIMING
  a_splice_in_tick :
  assert property (@(posedge clk) disable iff (rst) tick_step |-> !splice_pending_reg)
  else $error("%m: a near slot was not spliced within its tick");

  a_cascade_in_period :
  assert property (@(posedge clk) disable iff (rst) tick_step && period_step |-> !cascade_pending_reg)
  else $error("%m: a far slot cascade did not finish within its far period");

  // LIST INTEGRITY
  a_near_slot_matches :
  assert property (@(posedge clk) disable iff (rst)
      near_link |-> (slot_reg == placed_deadline[NEAR_W-1:0]))
  else $error("%m: entry linked into a near slot other than its deadline's");

  a_near_slot_ahead :
  assert property (@(posedge clk) disable iff (rst)
      near_link |-> (near_lead != 0) && (near_lead <= NEAR_SLOTS))
  else $error("%m: near entry linked outside the next turn of the wheel");

  a_far_slot_matches :
  assert property (@(posedge clk) disable iff (rst)
      far_link |-> (slot_reg - NEAR_SLOTS) == placed_deadline[TICK_W-2:FAR_LO])
  else $error("%m: entry linked into a far slot other than its deadline's");

  // The slot is chosen a cycle before the link, and a cascade that a far
  // period opens in between still runs after the link.
  a_far_slot_ahead :
  assert property (@(posedge clk) disable iff (rst) far_place |-> (far_lead >= 2))
  else $error("%m: far entry linked into a slot whose cascade has begun");

  a_cascade_takes_head :
  assert property (@(posedge clk) disable iff (rst)
      cascade_step |-> (entry_state == STATE_FAR) && !prev_rdata[CONN_W])
  else $error("%m: cascade took an entry that is not the head of a far slot");

  a_queue_ends_agree :
  assert property (@(posedge clk) disable iff (rst) expiry_head_reg[CONN_W] == expiry_tail_reg[CONN_W])
  else $error("%m: expiry queue head and tail disagree on emptiness");

  // FIRING
  a_pop_is_due :
  assert property (@(posedge clk) disable iff (rst) pop_step |-> entry_queued)
  else $error("%m: expiry queue held an entry whose deadline has not passed");

  a_pop_once :
  assert property (@(posedge clk) disable iff (rst) pop_step |-> !popped[p1_entry_reg])
  else $error("%m: one arming reached the expiry output twice");

  // The stream issues a pop only with room for it in the output queue.
  a_pop_has_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_push_ready)
  else $error("%m: the pop stream pushed an expiry into a full output queue");

  // A probe linked again by the stream follows the wheel rules of an arm.
  a_stream_near_slot :
  assert property (@(posedge clk) disable iff (rst)
      stream_place && stream_near |-> (stream_slot == stream_deadline[NEAR_W-1:0]) &&
      (stream_near_lead != 0) && (stream_near_lead <= NEAR_SLOTS))
  else $error("%m: probe linked again outside the next turn of the near wheel");

  a_stream_far_slot :
  assert property (@(posedge clk) disable iff (rst)
      stream_place && !stream_near |-> ((stream_slot - NEAR_SLOTS) == stream_deadline[TICK_W-2:FAR_LO]) &&
      (stream_far_lead >= 2))
  else $error("%m: probe linked again into a far slot other than its deadline's, or too late");

endmodule
