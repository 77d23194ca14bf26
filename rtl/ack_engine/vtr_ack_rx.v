// Receiver side of the ACK engine: responder record update at the fence exit.
`include "vtr_defs.vh"

module vtr_ack_rx #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter PEND_DEPTH = 32,                 // out-of-order message ends and read requests
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire enable, // initialization finished

    input wire [6:0] cfg_ack_coalesce,

    // connection command in progress
    input  wire              hold,       // start no event, drop drained bits of hold_conn
    input  wire [CONN_W-1:0] hold_conn,
    input  wire              kill,       // free every pending entry of hold_conn
    output wire              quiet,      // no event in progress and the drain empty

    // pending entries reserved by admission
    output wire pend_free,
    input  wire pend_reserve,

    // packets leaving the write fence
    input  wire                     s_placed_valid,
    output wire                     s_placed_ready,
    input  wire [       CONN_W-1:0] s_placed_conn,
    input  wire [   `VTR_GEN_W-1:0] s_placed_gen,
    input  wire [   `VTR_PSN_W-1:0] s_placed_psn,
    input  wire [   `VTR_OPC_W-1:0] s_placed_opcode,
    input  wire [              7:0] s_placed_flags,
    input  wire [`VTR_MSG_ID_W-1:0] s_placed_msg_id,
    input  wire [   `VTR_LEN_W-1:0] s_placed_msg_len,
    input  wire                     s_placed_ecn_ce,
    input  wire [              9:0] s_placed_rslot,
    input  wire [   `VTR_PSN_W-1:0] s_placed_snapshot_psn,
    input  wire [`VTR_BITMAP_W-1:0] s_placed_snapshot_map,
    input  wire                     s_placed_gap_changed,
    input  wire                     s_placed_write_error,

    // duplicates seen at the gap verdict
    input  wire                  s_dup_valid,
    output wire                  s_dup_ready,
    input  wire [    CONN_W-1:0] s_dup_conn,
    input  wire [`VTR_GEN_W-1:0] s_dup_gen,

    // responder record client of the context store
    output wire                      m_ctx_req_valid,
    input  wire                      m_ctx_req_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_req_rec,
    output wire [        CONN_W-1:0] m_ctx_req_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_req_gen,
    output wire [             511:0] m_ctx_req_data,
    output wire                      m_ctx_write_valid,
    input  wire                      m_ctx_write_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_write_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_write_rec,
    output wire [        CONN_W-1:0] m_ctx_write_conn,
    output wire [             511:0] m_ctx_write_data,
    input  wire                      s_ctx_rsp_valid,
    output wire                      s_ctx_rsp_ready,
    input  wire [             511:0] s_ctx_rsp_data,
    input  wire                      s_ctx_rsp_mismatch,

    // ordinary ACK requests to the queue
    output wire                  m_ack_valid,
    input  wire                  m_ack_space,  // queue has room for every event in flight
    output wire [    CONN_W-1:0] m_ack_conn,
    output wire [`VTR_GEN_W-1:0] m_ack_gen,

    // receive completions in receive sequence order
    output wire                      m_rdesc_consume_valid,
    input  wire                      m_rdesc_consume_ready,
    output wire [        CONN_W-1:0] m_rdesc_consume_conn,
    output wire [    `VTR_GEN_W-1:0] m_rdesc_consume_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_rdesc_consume_seq,
    output wire [    `VTR_LEN_W-1:0] m_rdesc_consume_byte_count,

    // read requests reaching the placed PSN
    output wire                  m_rwork_activate_valid,
    input  wire                  m_rwork_activate_ready,
    output wire [    CONN_W-1:0] m_rwork_activate_conn,
    output wire [`VTR_GEN_W-1:0] m_rwork_activate_gen,
    output wire [           9:0] m_rwork_activate_rslot,

    // timer restarts for applied read responses, to the sender side
    output wire              m_restart_valid,
    input  wire              m_restart_ready,
    output wire [CONN_W-1:0] m_restart_conn,

    // completed reads, to the sender side
    output wire                  m_rdone_valid,
    input  wire                  m_rdone_ready,
    output wire [    CONN_W-1:0] m_rdone_conn,
    output wire [`VTR_GEN_W-1:0] m_rdone_gen,

    // host write errors and mismatched read responses
    output wire                  m_rfault_valid,
    input  wire                  m_rfault_ready,
    output wire [    CONN_W-1:0] m_rfault_conn,
    output wire [`VTR_GEN_W-1:0] m_rfault_gen,
    output wire [ `VTR_ST_W-1:0] m_rfault_status,

    // the same faults, reported to the register block
    output wire                  m_error_valid,
    input  wire                  m_error_ready,
    output wire [    CONN_W-1:0] m_error_conn,
    output wire [`VTR_GEN_W-1:0] m_error_gen,
    output wire [ `VTR_ST_W-1:0] m_error_status
);

  localparam PSN_W = `VTR_PSN_W;
  localparam MAP_W = `VTR_BITMAP_W;
  localparam SEQ_W = `VTR_MSG_SEQ_W;
  localparam [PSN_W-1:0] MAP_SIZE = 64;
  localparam PEND_CW = $clog2(PEND_DEPTH + 1);
  localparam [PEND_CW:0] PEND_LIMIT = PEND_DEPTH[PEND_CW:0];
  localparam DRAIN_W = CONN_W + `VTR_GEN_W + PSN_W + 2 * MAP_W + 2 * SEQ_W + 1 + 6 + 32;

  localparam SLOTS = 4;  // events from lock or join to the end of stage B
  localparam [2:0] SLOT_LIMIT = 3'd3;  // locks, below the store's four response credits
  localparam [3:0] JOIN_WINDOW = 4'd6;  // joins taken this long after a lock's response
  localparam DRAIN_DEPTH = 8;
  localparam RESTART_DEPTH = 4;
  localparam [3:0] DRAIN_ROOM = DRAIN_DEPTH;
  localparam [3:0] RESTART_ROOM = RESTART_DEPTH;

  // INTAKE
  // Two events wait here for their lock or join. The ready depends only on
  // the queue's own count, never on the store's ready.
  localparam INTAKE_W = 1 + CONN_W + `VTR_GEN_W + PSN_W + `VTR_OPC_W + 1 + 1 + 32 + 1 + PSN_W +
      MAP_W + 1 + 1;

  reg  [  INTAKE_W-1:0] intake_reg                                                       [0:1];
  reg  [           1:0] intake_count_reg;
  reg  [  INTAKE_W-1:0] intake_in;
  wire [           1:0] intake_kept;  // entries left after the head leaves
  wire                  i_valid;
  wire                  i_dup;
  wire [    CONN_W-1:0] i_conn;
  wire [`VTR_GEN_W-1:0] i_gen;
  wire [     PSN_W-1:0] i_psn;
  wire [`VTR_OPC_W-1:0] i_opcode;
  wire                  i_last;
  wire                  i_ack_flag;
  wire [          31:0] i_data;  // message length, slot or read sequence
  wire                  i_ecn;
  wire [     PSN_W-1:0] i_snap_psn;
  wire [     MAP_W-1:0] i_snap_map;
  wire                  i_gap_changed;
  wire                  i_keep;

  // write errors wait here for the fault port
  reg                   fault_valid_reg;
  reg  [    CONN_W-1:0] fault_conn_reg;
  reg  [`VTR_GEN_W-1:0] fault_gen_reg;

  wire                  pend_full;
  wire                  fault_take;
  wire                  mismatch_fault;
  wire                  start_placed;
  wire                  start_fault;
  wire                  start_dup;
  wire                  in_keep;
  wire [     PSN_W-1:0] in_ahead;
  wire                  in_stall;
  reg  [   PEND_CW-1:0] reserved_reg;
  wire [   PEND_CW-1:0] pend_used;
  reg  [   PEND_CW-1:0] keep_flight_reg;  // events holding a table reservation in flight
  wire                  spend_reservation;
  wire                  intake_free;

  // A message end or read request at or above its own snapshot stays above
  // the placed PSN, so it needs a pending entry when it is applied.
  assign in_ahead = s_placed_psn - s_placed_snapshot_psn;
  assign in_keep = !in_ahead[PSN_W-1] && (s_placed_opcode == `VTR_OPC_READ_REQ ||
      (s_placed_flags[`VTR_FLAG_LAST] &&
       (s_placed_opcode == `VTR_OPC_SEND || s_placed_opcode == `VTR_OPC_READ_RESP)));
  assign intake_free = enable && !hold && intake_count_reg != 2'd2;
  assign start_placed = intake_free && s_placed_valid && !s_placed_write_error;
  assign start_fault = enable && !hold && s_placed_valid && s_placed_write_error &&
      !fault_valid_reg;
  assign start_dup = intake_free && !s_placed_valid && s_dup_valid;
  assign s_placed_ready = start_placed || start_fault;
  assign s_dup_ready = start_dup;

  // LOCK ISSUE AND JOIN
  // A lock waits while an event of the same connection is in flight, and is
  // issued in the cycle after that event's writeback is taken, which the
  // store serves without parking. Output queues are counted against every
  // event in flight, so a writeback never waits for one.
  //
  // An event of the same connection and generation as the newest slot joins
  // that slot's lock instead, while the newest slot has not reached stage B.
  // It takes the new record of the slot before it as that slot leaves stage
  // A, and only the last event of the chain writes back.
  reg  [     SLOTS-1:0] slot_valid_reg;
  reg  [    CONN_W-1:0] slot_conn_reg                                                   [0:SLOTS-1];
  reg  [`VTR_GEN_W-1:0] slot_gen_reg                                                    [0:SLOTS-1];
  reg  [     PSN_W-1:0] slot_psn_reg                                                    [0:SLOTS-1];
  reg  [`VTR_OPC_W-1:0] slot_opcode_reg                                                 [0:SLOTS-1];
  reg  [     SLOTS-1:0] slot_dup_reg;
  reg  [     SLOTS-1:0] slot_last_reg;
  reg  [     SLOTS-1:0] slot_ack_flag_reg;
  reg  [     SLOTS-1:0] slot_ecn_reg;
  reg  [     SLOTS-1:0] slot_gap_changed_reg;
  reg  [     SLOTS-1:0] slot_keep_reg;
  reg  [     SLOTS-1:0] slot_join_reg;  // rides on the lock of the slot before
  reg  [           3:0] tail_age_reg;  // cycles since the newest lock's response
  reg                   tail_answered_reg;  // the newest lock's response was taken
  reg  [           1:0] tail_lock_reg;  // slot of the newest lock
  reg  [          31:0] slot_data_reg                                                   [0:SLOTS-1];
  reg  [     PSN_W-1:0] slot_snap_psn_reg                                               [0:SLOTS-1];
  reg  [     MAP_W-1:0] slot_snap_map_reg                                               [0:SLOTS-1];
  reg  [           1:0] alloc_ptr_reg;
  reg  [           1:0] rsp_ptr_reg;
  reg  [           2:0] slots_used;
  wire [     SLOTS-1:0] slot_hazard;
  wire                  hazard;
  wire [           3:0] drain_count;
  wire [           2:0] restart_count;
  wire                  queues_room;
  wire                  lock_want;
  wire                  lock_issue;
  wire [           1:0] tail_slot;
  wire                  tail_in_b;
  wire                  join_issue;
  wire                  intake_leave;
  wire                  wb_valid;
  wire                  wb_done;
  reg                   lock_hold_reg;  // a lock offered to the store and not yet taken
  reg                   yield_reg;  // the builder's turn at a record just written back
  reg  [    CONN_W-1:0] yield_conn_reg;
  reg  [`VTR_RSP_W-1:0] write_reg;
  reg  [`VTR_RSP_W-1:0] rec_next;
  reg  [           1:0] a_slot_reg;
  reg  [           1:0] b_slot_reg;
  reg                   a_valid_reg;
  reg                   b_valid_reg;
  reg                   a_mismatch_reg;
  reg                   b_mismatch_reg;
  wire                  rsp_take;
  wire                  forward_take;
  wire                  forward_from_a;
  wire                  forward_from_b;
  reg                   b_handed_reg;  // the record in stage B was already handed on
  wire                  a_load;
  wire                  a_move;
  wire                  b_leave;

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_hazard
      assign slot_hazard[slot_index] = slot_valid_reg[slot_index] &&
          slot_conn_reg[slot_index] == i_conn;
    end
  endgenerate

  integer slot_count_index;
  always @* begin
    slots_used = 3'd0;
    for (
        slot_count_index = 0; slot_count_index < SLOTS; slot_count_index = slot_count_index + 1
    ) begin
      slots_used = slots_used + {2'd0, slot_valid_reg[slot_count_index]};
    end
  end

  assign hazard = |slot_hazard;
  assign queues_room = (drain_count + {1'b0, slots_used} < DRAIN_ROOM) &&
      ({1'b0, restart_count} + {1'b0, slots_used} < RESTART_ROOM) && m_ack_space;
  assign in_stall = i_valid && i_keep && (reserved_reg == {PEND_CW{1'b0}}) &&
      ({1'b0, pend_used} + {1'b0, keep_flight_reg} >= PEND_LIMIT);
  assign lock_want = i_valid && !hold && !hazard && (slots_used < SLOT_LIMIT) && queues_room &&
      !in_stall && !(yield_reg && yield_conn_reg == i_conn);

  assign tail_slot = alloc_ptr_reg - 2'd1;
  assign tail_in_b = b_valid_reg && b_slot_reg == tail_slot;
  assign join_issue = i_valid && !hold && slot_valid_reg[tail_slot] && !tail_in_b &&
      slot_conn_reg[tail_slot] == i_conn && slot_gen_reg[tail_slot] == i_gen &&
      (!tail_answered_reg || tail_age_reg < JOIN_WINDOW) && (slots_used < SLOTS) && queues_room &&
      !in_stall;
  assign intake_leave = lock_issue || join_issue;

  // Locks go to the request port and writebacks to the writeback port, so a
  // lock offered and held there never delays the writeback of an earlier one.
  assign m_ctx_req_valid = lock_hold_reg || lock_want;
  assign lock_issue = m_ctx_req_valid && m_ctx_req_ready;
  assign wb_done = wb_valid && m_ctx_write_ready;
  assign spend_reservation = intake_leave && i_keep && (reserved_reg != {PEND_CW{1'b0}});

  // A record written back with ACK_QUEUED set is wanted by the builder. Its
  // connection is not locked again in the next cycle, so a builder lock parked
  // on it wins the store's next turn. Otherwise a chain that relocks at once
  // would keep the builder out for a whole burst.
  always @(posedge clk) begin
    if (rst) begin
      yield_reg <= 1'b0;
    end else begin
      yield_reg <= wb_done && write_reg[`VTR_RSP_ACK_QUEUED];
    end
  end

  always @(posedge clk) begin
    if (wb_done) begin
      yield_conn_reg <= slot_conn_reg[b_slot_reg];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lock_hold_reg <= 1'b0;
    end else begin
      lock_hold_reg <= m_ctx_req_valid && !m_ctx_req_ready;
    end
  end

  always @* begin
    intake_in = {INTAKE_W{1'b0}};
    if (start_placed) begin
      intake_in = {
        1'b0,
        s_placed_conn,
        s_placed_gen,
        s_placed_psn,
        s_placed_opcode,
        s_placed_flags[`VTR_FLAG_LAST],
        s_placed_flags[`VTR_FLAG_ACK_REQ],
        (s_placed_opcode == `VTR_OPC_SEND) ? s_placed_msg_len :
            (s_placed_opcode == `VTR_OPC_READ_REQ) ? {22'd0, s_placed_rslot} : s_placed_msg_id,
        s_placed_ecn_ce,
        s_placed_snapshot_psn,
        s_placed_snapshot_map,
        s_placed_gap_changed,
        in_keep
      };
    end else begin
      intake_in = {
        1'b1,
        s_dup_conn,
        s_dup_gen,
        {PSN_W{1'b0}},
        {`VTR_OPC_W{1'b0}},
        1'b0,
        1'b1,
        32'd0,
        1'b0,
        {PSN_W{1'b0}},
        {MAP_W{1'b0}},
        1'b0,
        1'b0
      };
    end
  end

  assign {i_dup, i_conn, i_gen, i_psn, i_opcode, i_last, i_ack_flag, i_data, i_ecn, i_snap_psn,
          i_snap_map, i_gap_changed, i_keep} = intake_reg[0];
  assign i_valid = intake_count_reg != 2'd0;
  assign intake_kept = intake_count_reg - {1'b0, intake_leave};

  // INTAKE CLEAR
  // A command clears the intake entries of its connection together with the
  // pending entries, so an event placed before the command never runs after
  // it. The kill comes while the command holds the intake, so no entry
  // arrives or leaves in that cycle. A cleared entry gives back its table
  // reservation as if it had left.
  wire [1:0] intake_dead;
  wire [1:0] dead_keep;
  wire [1:0] dead_spend;

  assign intake_dead[0] = kill && i_valid && i_conn == hold_conn;
  assign intake_dead[1] = kill && intake_count_reg == 2'd2 &&
      intake_reg[1][INTAKE_W-2-:CONN_W] == hold_conn;
  assign dead_keep = {intake_dead[1] && intake_reg[1][0], intake_dead[0] && i_keep};
  assign dead_spend = {1'b0, dead_keep[0]} + {1'b0, dead_keep[1]};

  always @(posedge clk) begin
    if (rst) begin
      intake_count_reg <= 2'd0;
    end else begin
      intake_count_reg <= intake_kept + {1'b0, start_placed || start_dup} -
          {1'b0, intake_dead[0]} - {1'b0, intake_dead[1]};
    end
  end

  always @(posedge clk) begin
    if (intake_leave || (intake_dead[0] && !intake_dead[1])) begin
      intake_reg[0] <= intake_reg[1];
    end
    if (start_placed || start_dup) begin
      intake_reg[intake_kept[0]] <= intake_in;
    end
  end

  always @(posedge clk) begin
    if (start_fault) begin
      fault_conn_reg <= s_placed_conn;
      fault_gen_reg  <= s_placed_gen;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fault_valid_reg <= 1'b0;
    end else if (start_fault) begin
      fault_valid_reg <= 1'b1;
    end else if (fault_take) begin
      fault_valid_reg <= 1'b0;
    end
  end

  // EVENT SLOTS
  // Events stay in their slot from the lock or join to the end of stage B.
  // Locks, responses, stage A and writebacks are all in slot order.

  always @(posedge clk) begin
    if (intake_leave) begin
      slot_conn_reg[alloc_ptr_reg]        <= i_conn;
      slot_gen_reg[alloc_ptr_reg]         <= i_gen;
      slot_psn_reg[alloc_ptr_reg]         <= i_psn;
      slot_opcode_reg[alloc_ptr_reg]      <= i_opcode;
      slot_dup_reg[alloc_ptr_reg]         <= i_dup;
      slot_last_reg[alloc_ptr_reg]        <= i_last;
      slot_ack_flag_reg[alloc_ptr_reg]    <= i_ack_flag;
      slot_ecn_reg[alloc_ptr_reg]         <= i_ecn;
      slot_gap_changed_reg[alloc_ptr_reg] <= i_gap_changed;
      slot_keep_reg[alloc_ptr_reg]        <= i_keep;
      slot_data_reg[alloc_ptr_reg]        <= i_data;
      slot_snap_psn_reg[alloc_ptr_reg]    <= i_snap_psn;
      slot_snap_map_reg[alloc_ptr_reg]    <= i_snap_map;
    end
  end

  // The join window keeps every lock short of the store's 16-cycle limit,
  // with room for the joined events ahead of the last one and for a
  // writeback that waits behind other clients' writebacks. A lock parked in
  // the store takes joins until its response, which at most fill the slots.
  always @(posedge clk) begin
    if (lock_issue) begin
      tail_lock_reg <= alloc_ptr_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tail_answered_reg <= 1'b1;
      tail_age_reg <= JOIN_WINDOW;
    end else if (lock_issue) begin
      tail_answered_reg <= 1'b0;
      tail_age_reg <= 4'd0;
    end else if (!tail_answered_reg) begin
      tail_answered_reg <= rsp_take && rsp_ptr_reg == tail_lock_reg;
    end else if (tail_age_reg != JOIN_WINDOW) begin
      tail_age_reg <= tail_age_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_join_reg  <= {SLOTS{1'b0}};
      alloc_ptr_reg  <= 2'd0;
      rsp_ptr_reg    <= 2'd0;
    end else begin
      if (b_leave) begin
        slot_valid_reg[b_slot_reg] <= 1'b0;
      end
      if (intake_leave) begin
        slot_valid_reg[alloc_ptr_reg] <= 1'b1;
        slot_join_reg[alloc_ptr_reg] <= join_issue;
        alloc_ptr_reg <= alloc_ptr_reg + 2'd1;
      end
      if (a_load) begin
        rsp_ptr_reg <= rsp_ptr_reg + 2'd1;
      end
    end
  end

  // STAGE A, AT THE LOCK RESPONSE OR THE FORWARDED RECORD
  wire [`VTR_RSP_W-1:0] rec_in;
  wire [     PSN_W-1:0] placed_in;
  wire [     PSN_W-1:0] shift_full;
  wire [     PSN_W-1:0] pos_full;
  wire [           6:0] shift_in;
  wire                  pos_ok;
  wire [     MAP_W-1:0] own_bit;
  wire                  own_end;
  wire                  own_rreq;
  wire                  r_dup;
  wire                  r_last;
  wire [`VTR_OPC_W-1:0] r_opcode;
  wire                  next_join;

  assign r_dup = slot_dup_reg[rsp_ptr_reg];
  assign r_last = slot_last_reg[rsp_ptr_reg];
  assign r_opcode = slot_opcode_reg[rsp_ptr_reg];
  assign rec_in = !next_join ? s_ctx_rsp_data[`VTR_RSP_W-1:0] : a_valid_reg ? rec_next : write_reg;
  assign placed_in = rec_in[`VTR_RSP_PLACED_PSN];
  assign shift_full = r_dup ? {PSN_W{1'b0}} : slot_snap_psn_reg[rsp_ptr_reg] - placed_in;
  assign pos_full = slot_psn_reg[rsp_ptr_reg] - placed_in;
  // A snapshot behind the placed PSN cannot happen in order; treat it as no move.
  assign shift_in = shift_full[PSN_W-1] ? 7'd0 : (shift_full > MAP_SIZE) ? 7'd64 : shift_full[6:0];
  assign pos_ok = !r_dup && (pos_full < MAP_SIZE);
  assign own_bit = pos_ok ? ({{(MAP_W - 1) {1'b0}}, 1'b1} << pos_full[5:0]) : {MAP_W{1'b0}};
  assign own_end = r_last && (r_opcode == `VTR_OPC_SEND || r_opcode == `VTR_OPC_READ_RESP);
  assign own_rreq = (r_opcode == `VTR_OPC_READ_REQ) || (r_opcode == `VTR_OPC_READ_RESP && r_last);
  // A joined slot enters stage A, in order, in the cycle the slot before it
  // moves to stage B, with that slot's new record. If it joined too late for
  // that, it takes the registered record from stage B in the next cycle, when
  // stage A is always empty. A response meanwhile belongs to a later slot and
  // stays in the store.
  assign next_join = slot_valid_reg[rsp_ptr_reg] && slot_join_reg[rsp_ptr_reg];
  assign forward_from_a = next_join && a_valid_reg && a_move;
  assign forward_from_b = next_join && !a_valid_reg && b_valid_reg &&
      b_slot_reg == rsp_ptr_reg - 2'd1;
  assign forward_take = forward_from_a || forward_from_b;
  assign rsp_take = s_ctx_rsp_valid && !next_join && (!a_valid_reg || a_move);
  assign s_ctx_rsp_ready = !next_join && (!a_valid_reg || a_move);
  assign a_load = rsp_take || forward_take;

  reg [`VTR_RSP_W-1:0] rec_reg;
  reg [     MAP_W-1:0] end_m_reg;
  reg [     MAP_W-1:0] rreq_m_reg;
  reg [     MAP_W-1:0] out_mask_reg;
  reg [           6:0] shift_reg;
  reg                  own_out_reg;
  reg                  own_keep_reg;
  reg [           5:0] own_pos_reg;

  always @(posedge clk) begin
    if (a_load) begin
      a_slot_reg <= rsp_ptr_reg;
      a_mismatch_reg <= !next_join ? s_ctx_rsp_mismatch : a_valid_reg ? a_mismatch_reg :
          b_mismatch_reg;
      rec_reg <= rec_in;
      end_m_reg <= rec_in[`VTR_RSP_MSG_END] | (own_end ? own_bit : {MAP_W{1'b0}});
      rreq_m_reg <= rec_in[`VTR_RSP_READ_REQ] | (own_rreq ? own_bit : {MAP_W{1'b0}});
      out_mask_reg <= shift_in[6] ? {MAP_W{1'b1}} : ~({MAP_W{1'b1}} << shift_in[5:0]);
      shift_reg <= shift_in;
      own_out_reg <= (own_end || own_rreq) && pos_ok && ({1'b0, pos_full[5:0]} < shift_in);
      own_keep_reg <= (own_end || own_rreq) && pos_ok && ({1'b0, pos_full[5:0]} >= shift_in);
      own_pos_reg <= pos_full[5:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else if (a_load) begin
      a_valid_reg <= 1'b1;
    end else if (a_move) begin
      a_valid_reg <= 1'b0;
    end
  end

  // STAGE B
  wire    [MAP_W-1:0] out_end;
  wire    [MAP_W-1:0] out_rreq;
  reg     [      6:0] send_count;
  reg     [      6:0] resp_count;
  integer             bit_index;
  wire                a_dup;
  wire    [MAP_W-1:0] a_snap_map;
  wire    [PSN_W-1:0] a_snap_psn;

  assign a_dup = slot_dup_reg[a_slot_reg];
  assign a_snap_map = slot_snap_map_reg[a_slot_reg];
  assign a_snap_psn = slot_snap_psn_reg[a_slot_reg];
  assign out_end = end_m_reg & out_mask_reg;
  assign out_rreq = rreq_m_reg & out_mask_reg;

  always @* begin
    send_count = 7'd0;
    resp_count = 7'd0;
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin
      send_count = send_count + {6'd0, out_end[bit_index] & ~out_rreq[bit_index]};
      resp_count = resp_count + {6'd0, out_end[bit_index] & out_rreq[bit_index]};
    end
  end

  wire       map_turned;
  wire [7:0] coalesce_next;
  wire       want_ack;

  assign map_turned = (rec_reg[`VTR_RSP_PLACED_MAP] == {MAP_W{1'b0}}) !=
      (a_snap_map == {MAP_W{1'b0}});
  assign coalesce_next = (rec_reg[`VTR_RSP_COALESCE] == 8'hFF) ? 8'hFF :
      rec_reg[`VTR_RSP_COALESCE] + 8'd1;
  assign want_ack = a_dup || slot_ack_flag_reg[a_slot_reg] || slot_gap_changed_reg[a_slot_reg] ||
      map_turned || (coalesce_next >= {1'b0, cfg_ack_coalesce});

  always @* begin
    rec_next = rec_reg;
    if (!a_dup) begin
      if (shift_reg != 7'd0) begin
        rec_next[`VTR_RSP_PLACED_PSN] = a_snap_psn;
      end
      rec_next[`VTR_RSP_PLACED_MAP] = a_snap_map;
      rec_next[`VTR_RSP_MSG_END] = end_m_reg >> shift_reg;
      rec_next[`VTR_RSP_READ_REQ] = rreq_m_reg >> shift_reg;
      rec_next[`VTR_RSP_RECV_SEQ] = rec_reg[`VTR_RSP_RECV_SEQ] + {9'd0, send_count};
      rec_next[`VTR_RSP_READ_DONE] = rec_reg[`VTR_RSP_READ_DONE] + {9'd0, resp_count};
      rec_next[`VTR_RSP_ECN_SEEN] = rec_reg[`VTR_RSP_ECN_SEEN] | slot_ecn_reg[a_slot_reg];
      rec_next[`VTR_RSP_COALESCE] = coalesce_next;
    end

    // Every ACK asked for restarts the count, a duplicate's included
    if (want_ack) begin
      rec_next[`VTR_RSP_ACK_QUEUED] = 1'b1;
      rec_next[`VTR_RSP_COALESCE]   = 8'd0;
    end
  end

  reg             push_ack_reg;
  reg             push_drain_reg;
  reg [MAP_W-1:0] drain_end_reg;
  reg [MAP_W-1:0] drain_rreq_reg;
  reg [PSN_W-1:0] drain_base_reg;
  reg [SEQ_W-1:0] drain_recv_reg;
  reg [SEQ_W-1:0] drain_read_reg;
  reg             drain_own_out_reg;
  reg [      5:0] drain_own_pos_reg;
  reg             insert_reg;

  assign a_move = a_valid_reg && (!b_valid_reg || b_leave);

  always @(posedge clk) begin
    if (a_move) begin
      b_slot_reg        <= a_slot_reg;
      b_mismatch_reg    <= a_mismatch_reg;
      b_handed_reg      <= forward_from_a;
      write_reg         <= rec_next;
      push_ack_reg      <= want_ack && !rec_reg[`VTR_RSP_ACK_QUEUED];
      push_drain_reg    <= |(out_end | out_rreq);
      drain_end_reg     <= out_end;
      drain_rreq_reg    <= out_rreq;
      drain_base_reg    <= rec_reg[`VTR_RSP_PLACED_PSN];
      drain_recv_reg    <= rec_reg[`VTR_RSP_RECV_SEQ];
      drain_read_reg    <= rec_reg[`VTR_RSP_READ_DONE];
      drain_own_out_reg <= own_out_reg;
      drain_own_pos_reg <= own_pos_reg;
      insert_reg        <= own_keep_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else if (a_move) begin
      b_valid_reg <= 1'b1;
    end else if (b_leave) begin
      b_valid_reg <= 1'b0;
    end
  end

  // WRITEBACK
  // An event whose lock met a stale generation holds no lock, so it leaves
  // stage B with no writeback and no effect. An event followed by a joined
  // one hands its record on instead of writing it back, and its outputs
  // are pushed at the hand-over.
  wire       b_dup;
  wire       b_keep;
  wire       b_forward;
  wire       b_commit;
  wire       b_handed;
  wire [1:0] b_next_slot;

  assign b_next_slot = b_slot_reg + 2'd1;
  assign b_forward = slot_valid_reg[b_next_slot] && slot_join_reg[b_next_slot];
  assign wb_valid = b_valid_reg && !b_mismatch_reg && !b_forward;
  assign b_handed = b_forward && (b_handed_reg || forward_from_b);
  assign b_leave = b_valid_reg && (b_mismatch_reg || wb_done || b_handed);
  assign b_commit = b_valid_reg && !b_mismatch_reg && (wb_done || b_handed);
  assign b_dup = slot_dup_reg[b_slot_reg];
  assign b_keep = slot_keep_reg[b_slot_reg];

  assign m_ctx_req_op = `VTR_CTX_OP_LOCK;
  assign m_ctx_req_rec = `VTR_CTX_REC_RSP;
  assign m_ctx_req_conn = i_conn;
  assign m_ctx_req_gen = i_gen;
  assign m_ctx_req_data = 512'd0;

  assign m_ctx_write_valid = wb_valid;
  assign m_ctx_write_op = `VTR_CTX_OP_WRITEBACK;
  assign m_ctx_write_rec = `VTR_CTX_REC_RSP;
  assign m_ctx_write_conn = slot_conn_reg[b_slot_reg];
  assign m_ctx_write_data = {{(512 - `VTR_RSP_W) {1'b0}}, write_reg};

  assign m_ack_valid = b_commit && push_ack_reg;
  assign m_ack_conn = slot_conn_reg[b_slot_reg];
  assign m_ack_gen = slot_gen_reg[b_slot_reg];

  // PENDING TABLE
  // Message ends and read requests placed above the placed PSN keep their
  // length, slot or read sequence here until the placed PSN passes them.
  wire                  pend_hit;
  wire [          31:0] pend_hit_data;
  wire                  pend_insert;
  wire                  pend_remove;
  wire [    CONN_W-1:0] look_conn;
  wire [`VTR_GEN_W-1:0] look_gen;
  wire [     PSN_W-1:0] look_psn;

  assign pend_insert = b_commit && insert_reg;

  vtr_ack_pend #(
      .CONN_W(CONN_W),
      .DEPTH (PEND_DEPTH)
  ) u_pend (
      .clk        (clk),
      .rst        (rst),
      .insert     (pend_insert),
      .insert_conn(slot_conn_reg[b_slot_reg]),
      .insert_gen (slot_gen_reg[b_slot_reg]),
      .insert_psn (slot_psn_reg[b_slot_reg]),
      .insert_data(slot_data_reg[b_slot_reg]),
      .look_conn  (look_conn),
      .look_gen   (look_gen),
      .look_psn   (look_psn),
      .hit        (pend_hit),
      .hit_data   (pend_hit_data),
      .remove     (pend_remove),
      .kill       (kill),
      .kill_conn  (hold_conn),
      .used       (pend_used),
      .full       (pend_full)
  );

  // RESERVATIONS
  // Admission takes an entry for every packet that will need one, and the
  // entry is spent when that packet is applied or dropped here. With every
  // such packet reserved, the fence exit never waits for the table.

  // A reservation is spent when its packet's lock is issued or joined, or when the
  // packet is taken as a write error, and the event then counts in flight
  // until it leaves stage B.
  wire spend_fault;
  assign spend_fault = start_fault && in_keep && (reserved_reg != {PEND_CW{1'b0}});
  assign pend_free = enable &&
      ({2'b0, pend_used} + {2'b0, keep_flight_reg} + {2'b0, reserved_reg} < {1'b0, PEND_LIMIT});

  always @(posedge clk) begin
    if (rst) begin
      reserved_reg <= {PEND_CW{1'b0}};
      keep_flight_reg <= {PEND_CW{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {{(PEND_CW - 1) {1'b0}}, pend_reserve && pend_free} -
          {{(PEND_CW - 1) {1'b0}}, spend_reservation || spend_fault} -
          ((reserved_reg < {{(PEND_CW - 2) {1'b0}}, dead_spend}) ? reserved_reg :
           {{(PEND_CW - 2) {1'b0}}, dead_spend});
      keep_flight_reg <= keep_flight_reg + {{(PEND_CW - 1) {1'b0}}, intake_leave && i_keep} -
          {{(PEND_CW - 1) {1'b0}}, b_leave && b_keep};
    end
  end

  // TIMER RESTARTS
  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (RESTART_DEPTH),
      .STORAGE("FLOP")
  ) u_restart_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (b_commit && !b_dup && slot_opcode_reg[b_slot_reg] == `VTR_OPC_READ_RESP),
      .s_ready    (),
      .s_data     (slot_conn_reg[b_slot_reg]),
      .m_valid    (m_restart_valid),
      .m_ready    (m_restart_ready),
      .m_data     (m_restart_conn),
      .count      (restart_count),
      .almost_full()
  );

  // DRAIN QUEUE
  wire               drain_space;
  wire               drain_in_valid;
  wire [DRAIN_W-1:0] drain_in_data;
  wire               drain_out_valid;
  wire               drain_out_ready;
  wire [DRAIN_W-1:0] drain_out_data;

  assign drain_in_valid = b_commit && push_drain_reg;
  assign drain_in_data = {
    slot_conn_reg[b_slot_reg],
    slot_gen_reg[b_slot_reg],
    drain_base_reg,
    drain_end_reg,
    drain_rreq_reg,
    drain_recv_reg,
    drain_read_reg,
    drain_own_out_reg,
    drain_own_pos_reg,
    slot_data_reg[b_slot_reg]
  };

  vtr_fifo #(
      .WIDTH  (DRAIN_W),
      .DEPTH  (DRAIN_DEPTH),
      .STORAGE("FLOP")
  ) u_drain_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (drain_in_valid),
      .s_ready    (drain_space),
      .s_data     (drain_in_data),
      .m_valid    (drain_out_valid),
      .m_ready    (drain_out_ready),
      .m_data     (drain_out_data),
      .count      (drain_count),
      .almost_full()
  );

  // DRAIN WALK
  wire [    CONN_W-1:0] d_conn;
  wire [`VTR_GEN_W-1:0] d_gen;
  wire [     PSN_W-1:0] d_base;
  wire [     MAP_W-1:0] d_end;
  wire [     MAP_W-1:0] d_rreq;
  wire [     SEQ_W-1:0] d_recv_base;
  wire [     SEQ_W-1:0] d_read_base;
  wire                  d_own_out;
  wire [           5:0] d_own_pos;
  wire [          31:0] d_own_data;

  assign {d_conn, d_gen, d_base, d_end, d_rreq, d_recv_base, d_read_base, d_own_out, d_own_pos,
          d_own_data} = drain_out_data;

  reg  [MAP_W-1:0] done_bits_reg;  // bits of the head entry already acted on
  reg  [SEQ_W-1:0] recv_step_reg;
  reg  [SEQ_W-1:0] read_step_reg;
  wire [MAP_W-1:0] left_bits;
  reg  [      5:0] pick;
  wire             pick_end;
  wire             pick_rreq;
  wire [     31:0] pick_data;
  wire             step;
  wire             last_step;

  assign left_bits = (d_end | d_rreq) & ~done_bits_reg;

  always @* begin
    pick = 6'd0;
    for (bit_index = MAP_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (left_bits[bit_index]) begin
        pick = bit_index[5:0];
      end
    end
  end

  assign pick_end  = d_end[pick];
  assign pick_rreq = d_rreq[pick];
  assign look_conn = d_conn;
  assign look_gen  = d_gen;
  assign look_psn  = d_base + {{(PSN_W - 6) {1'b0}}, pick};
  assign pick_data = (d_own_out && d_own_pos == pick) ? d_own_data : pend_hit_data;

  // A drained entry of a connection under a command is discarded whole,
  // because the command frees its pending entries.
  wire              d_live;
  // The command does not wait for the drain, because the drain can wait for
  // the work-queue fetch, which can wait for admission, which waits for our
  // intake. Entries queued when the pending entries are cleared are counted
  // at the clear, and those of the connection among them are discarded too.
  reg  [       3:0] purge_count_reg;
  reg  [CONN_W-1:0] purge_conn_reg;
  wire              d_pop;
  wire              d_discard;

  assign d_pop = drain_out_valid && drain_out_ready;
  assign d_discard = drain_out_valid && d_conn == (hold ? hold_conn : purge_conn_reg) &&
      (hold || purge_count_reg != 4'd0);

  always @(posedge clk) begin
    if (kill) begin
      purge_conn_reg <= hold_conn;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      purge_count_reg <= 4'd0;
    end else if (kill) begin
      purge_count_reg <= drain_count - {3'd0, d_pop};
    end else if (d_pop && purge_count_reg != 4'd0) begin
      purge_count_reg <= purge_count_reg - 4'd1;
    end
  end
  assign d_live = drain_out_valid && !d_discard;

  wire is_send_end;
  wire is_resp_end;
  wire is_read_req;
  wire resp_match;
  wire [SEQ_W-1:0] read_expect;

  assign is_send_end = d_live && pick_end && !pick_rreq;
  assign is_resp_end = d_live && pick_end && pick_rreq;
  assign is_read_req = d_live && !pick_end && pick_rreq;
  assign read_expect = d_read_base + read_step_reg;
  assign resp_match  = pick_data[SEQ_W-1:0] == read_expect;

  // DRAIN OUTPUT SLICE
  // Consumes, activations and read sequence mismatches share one slice, so
  // they leave in drain order. The slice cuts the pick, the pending table
  // lookup and the sequence sum off the work-queue fetch's request registers.
  localparam OUT_CONSUME = 2'd0;
  localparam OUT_ACTIVATE = 2'd1;
  localparam OUT_MISMATCH = 2'd2;
  localparam OUT_W = 2 + CONN_W + `VTR_GEN_W + SEQ_W + 32;

  wire                  out_valid;
  wire                  out_ready;
  wire [           1:0] out_kind;
  wire [     OUT_W-1:0] out_data;
  wire                  slice_valid;
  wire                  slice_ready;
  wire [     OUT_W-1:0] slice_data;
  wire [           1:0] slice_kind;
  wire [    CONN_W-1:0] slice_conn;
  wire [`VTR_GEN_W-1:0] slice_gen;
  wire [     SEQ_W-1:0] slice_seq;
  wire [          31:0] slice_word;
  wire                  slice_empty;
  wire                  slice_fault;
  wire                  host_fault;
  wire                  error_space;

  assign mismatch_fault = is_resp_end && !resp_match;
  assign out_kind = is_read_req ? OUT_ACTIVATE : mismatch_fault ? OUT_MISMATCH : OUT_CONSUME;
  assign out_valid = (is_send_end || is_read_req || mismatch_fault) && !fault_valid_reg;
  assign out_data = {out_kind, d_conn, d_gen, d_recv_base + recv_step_reg, pick_data};

  vtr_skid #(
      .WIDTH(OUT_W)
  ) u_out_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_valid),
      .s_ready(out_ready),
      .s_data (out_data),
      .m_valid(slice_valid),
      .m_ready(slice_ready),
      .m_data (slice_data)
  );

  assign {slice_kind, slice_conn, slice_gen, slice_seq, slice_word} = slice_data;
  assign slice_empty = !slice_valid && out_ready;
  assign slice_fault = slice_valid && slice_kind == OUT_MISMATCH;
  assign slice_ready = slice_kind == OUT_ACTIVATE ? m_rwork_activate_ready :
      slice_kind == OUT_MISMATCH ? m_rfault_ready && error_space : m_rdesc_consume_ready;

  assign m_rdesc_consume_valid = slice_valid && slice_kind == OUT_CONSUME;
  assign m_rdesc_consume_conn = slice_conn;
  assign m_rdesc_consume_gen = slice_gen;
  assign m_rdesc_consume_seq = slice_seq;
  assign m_rdesc_consume_byte_count = slice_word;

  assign m_rwork_activate_valid = slice_valid && slice_kind == OUT_ACTIVATE;
  assign m_rwork_activate_conn = slice_conn;
  assign m_rwork_activate_gen = slice_gen;
  assign m_rwork_activate_rslot = slice_word[9:0];

  assign m_rdone_valid = is_resp_end && resp_match;
  assign m_rdone_conn = d_conn;
  assign m_rdone_gen = d_gen;

  // Fault channel: read sequence mismatches from the slice, and host write
  // errors when the slice is empty. The drain pushes nothing into the slice
  // while a write error waits, so a fault stays behind every output drained
  // before it and the write error is not starved. A fault is offered only
  // while its copy for the register block has room. Nothing else fills that
  // queue, so the offer never drops once made.
  assign host_fault = fault_valid_reg && slice_empty;
  assign m_rfault_valid = error_space && (slice_fault || host_fault);
  assign m_rfault_conn = slice_fault ? slice_conn : fault_conn_reg;
  assign m_rfault_gen = slice_fault ? slice_gen : fault_gen_reg;
  assign m_rfault_status = slice_fault ? `VTR_ST_REMOTE_INVALID : `VTR_ST_HOST_ERROR;
  assign fault_take = host_fault && m_rfault_ready && error_space;

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_GEN_W + `VTR_ST_W),
      .DEPTH  (2),
      .STORAGE("FLOP")
  ) u_error_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (m_rfault_valid && m_rfault_ready),
      .s_ready    (error_space),
      .s_data     ({m_rfault_conn, m_rfault_gen, m_rfault_status}),
      .m_valid    (m_error_valid),
      .m_ready    (m_error_ready),
      .m_data     ({m_error_conn, m_error_gen, m_error_status}),
      .count      (),
      .almost_full()
  );

  assign step = (out_valid && out_ready) || (m_rdone_valid && m_rdone_ready);
  assign last_step = step && ((left_bits & ~(({{(MAP_W - 1) {1'b0}}, 1'b1}) << pick)) == 0);
  assign drain_out_ready = last_step || d_discard;
  // An event still at the intake holds no lock, so the command need not
  // wait for it (its lock may wait for drain room). A lock already offered
  // stays offered under the command and counts as in progress.
  assign quiet = slot_valid_reg == {SLOTS{1'b0}} && !lock_hold_reg;
  assign pend_remove = step && !(d_own_out && d_own_pos == pick) && pend_hit;

  always @(posedge clk) begin
    if (rst) begin
      done_bits_reg <= {MAP_W{1'b0}};
      recv_step_reg <= {SEQ_W{1'b0}};
      read_step_reg <= {SEQ_W{1'b0}};
    end else if (last_step || d_discard) begin
      done_bits_reg <= {MAP_W{1'b0}};
      recv_step_reg <= {SEQ_W{1'b0}};
      read_step_reg <= {SEQ_W{1'b0}};
    end else if (step) begin
      done_bits_reg <= done_bits_reg | ({{(MAP_W - 1) {1'b0}}, 1'b1} << pick);
      recv_step_reg <= recv_step_reg + {{(SEQ_W - 1) {1'b0}}, is_send_end};
      read_step_reg <= read_step_reg + {{(SEQ_W - 1) {1'b0}}, is_resp_end};
    end
  end

endmodule
