// Wheel invariants: inserts stay in span and queues never overflow.
module vtr_pacer_wheel_chk #(
    parameter CONN_W = 12
) (
    input logic        clk,
    input logic        rst,
    input logic        s_insert_valid,
    input logic        s_insert_ready,
    input logic [36:0] insert_distance,
    input logic        insert_direct,
    input logic [ 7:0] queue_push,
    input logic [ 7:0] queue_in_ready,
    input logic        m_due_valid,
    input logic        m_due_ready,
    input logic        x_valid_reg,
    input logic [ 3:0] x_op_reg,
    input logic [36:0] cursor_reg,
    input logic [36:0] cursor_next,
    input logic        cascade_active_reg,
    input logic        pass_boundary,
    input logic        fine_re,
    input logic        issue_valid,
    input logic [ 3:0] issue_op,
    input logic        fine_chain,
    input logic        x_chain_reg,
    input logic        x_more_reg,
    input logic        link_next_valid,
    input logic [11:0] x_slot_reg
);

  localparam [3:0] OP_FINE_HEAD = 4'd0;
  localparam [3:0] OP_FINE_LINK = 4'd1;
  localparam [3:0] OP_INS_FINE = 4'd2;
  localparam [36:0] COARSE_SPAN = 37'd16777216;  // 4,096 coarse slots of 4,096 fine slots

  // INSERT SPAN
  // Rates are clamped so that no departure lies beyond the coarse span.
  a_insert_in_span :
  assert property (@(posedge clk) disable iff (rst)
      s_insert_valid && s_insert_ready && !insert_direct |-> insert_distance < COARSE_SPAN)
  else $error("%m: departure beyond the coarse wheel");

  // RELEASE QUEUES
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) (queue_push & ~queue_in_ready) == 8'd0)
  else $error("%m: push into a full release queue");

  // LIST WALK
  // A chain's next read waits for its link to come back, so back-to-back
  // walk reads of one slot alternate between its two chains.
  a_chain_turns :
  assert property (@(posedge clk) disable iff (rst)
      x_valid_reg && x_op_reg == OP_FINE_LINK && x_more_reg && issue_valid &&
      issue_op == OP_FINE_LINK |-> fine_chain != x_chain_reg)
  else $error("%m: walk read of a chain whose link is still being read");

  // The successor bit kept with each entry must match the link it announces
  a_more_matches :
  assert property (@(posedge clk) disable iff (rst)
      x_valid_reg && x_op_reg == OP_FINE_LINK && x_more_reg |-> link_next_valid)
  else $error("%m: entry announced a successor that its link does not hold");

  // An insert into the slot the cursor has read would never be walked
  a_insert_ahead :
  assert property (@(posedge clk) disable iff (rst)
      x_valid_reg && x_op_reg == OP_INS_FINE |-> x_slot_reg != cursor_reg[11:0])
  else $error("%m: fine insert behind the cursor");

  // CASCADE ORDER
  a_cursor_waits :
  assert property (@(posedge clk) disable iff (rst) cascade_active_reg && pass_boundary |-> $stable(
      cursor_reg
  ) || !$past(
      cascade_active_reg
  ))
  else $error("%m: cursor crossed a pass boundary with a pass open");

  // COVERAGE
  c_direct :
  cover property (@(posedge clk) disable iff (rst) s_insert_valid && s_insert_ready && insert_direct);
  c_coarse :
  cover property (@(posedge clk) disable iff (rst)
      s_insert_valid && s_insert_ready && insert_distance >= 37'd4096 && !insert_direct);
  c_walk_each_cycle :
  cover property (@(posedge clk) disable iff (rst)
      x_valid_reg && x_op_reg == OP_FINE_LINK ##1 x_valid_reg && x_op_reg == OP_FINE_LINK);
  c_cascade :
  cover property (@(posedge clk) disable iff (rst) cascade_active_reg);

endmodule
