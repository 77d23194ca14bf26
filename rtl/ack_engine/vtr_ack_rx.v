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
    input  wire                      s_ctx_rsp_valid,
    output wire                      s_ctx_rsp_ready,
    input  wire [             511:0] s_ctx_rsp_data,
    input  wire                      s_ctx_rsp_mismatch,

    // ordinary ACK requests to the queue
    output wire                  m_ack_valid,
    input  wire                  m_ack_space,  // queue not full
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
  localparam PEND_AW = (PEND_DEPTH > 1) ? $clog2(PEND_DEPTH) : 1;
  localparam PEND_CW = $clog2(PEND_DEPTH + 1);
  localparam [PEND_CW:0] PEND_LIMIT = PEND_DEPTH[PEND_CW:0];
  localparam DRAIN_W = CONN_W + `VTR_GEN_W + PSN_W + 2 * MAP_W + 2 * SEQ_W + 1 + 6 + 32;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOCK = 3'd1;
  localparam [2:0] S_WAIT = 3'd2;
  localparam [2:0] S_CALC = 3'd3;
  localparam [2:0] S_WRITE = 3'd4;
  localparam [2:0] S_FAULT = 3'd5;

  // EVENT REGISTERS
  reg  [           2:0] state_reg;
  reg                   dup_reg;
  reg  [    CONN_W-1:0] conn_reg;
  reg  [`VTR_GEN_W-1:0] gen_reg;
  reg  [     PSN_W-1:0] psn_reg;
  reg  [`VTR_OPC_W-1:0] opcode_reg;
  reg                   last_reg;
  reg                   ack_flag_reg;
  reg  [          31:0] data_reg;  // message length, slot or read sequence
  reg                   ecn_reg;
  reg  [     PSN_W-1:0] snap_psn_reg;
  reg  [     MAP_W-1:0] snap_map_reg;
  reg                   gap_changed_reg;
  reg                   keep_reg;

  wire                  drain_space;
  wire                  restart_space;
  wire                  pend_full;
  wire                  fault_take;
  wire                  mismatch_fault;
  wire                  start_placed;
  wire                  start_dup;
  wire                  in_keep;
  wire [     PSN_W-1:0] in_ahead;
  wire                  in_stall;
  reg  [   PEND_CW-1:0] reserved_reg;

  // A message end or read request at or above its own snapshot stays above
  // the placed PSN, so it needs a pending entry when it is applied.
  assign in_ahead = s_placed_psn - s_placed_snapshot_psn;
  assign in_keep = !in_ahead[PSN_W-1] && (s_placed_opcode == `VTR_OPC_READ_REQ ||
      (s_placed_flags[`VTR_FLAG_LAST] &&
       (s_placed_opcode == `VTR_OPC_SEND || s_placed_opcode == `VTR_OPC_READ_RESP)));
  assign in_stall = in_keep && (reserved_reg == {PEND_CW{1'b0}}) && pend_full;
  assign start_placed = (state_reg == S_IDLE) && enable && !hold && s_placed_valid &&
      (s_placed_write_error ? !mismatch_fault :
       (drain_space && !in_stall && m_ack_space &&
        (restart_space || s_placed_opcode != `VTR_OPC_READ_RESP)));
  assign start_dup = (state_reg == S_IDLE) && enable && !hold && !s_placed_valid && s_dup_valid &&
      m_ack_space;
  assign s_placed_ready = start_placed;
  assign s_dup_ready = start_dup;

  always @(posedge clk) begin
    if (start_placed) begin
      dup_reg         <= 1'b0;
      conn_reg        <= s_placed_conn;
      gen_reg         <= s_placed_gen;
      psn_reg         <= s_placed_psn;
      opcode_reg      <= s_placed_opcode;
      last_reg        <= s_placed_flags[`VTR_FLAG_LAST];
      ack_flag_reg    <= s_placed_flags[`VTR_FLAG_ACK_REQ];
      ecn_reg         <= s_placed_ecn_ce;
      snap_psn_reg    <= s_placed_snapshot_psn;
      snap_map_reg    <= s_placed_snapshot_map;
      gap_changed_reg <= s_placed_gap_changed;
      keep_reg        <= in_keep;
      if (s_placed_opcode == `VTR_OPC_SEND) begin
        data_reg <= s_placed_msg_len;
      end else if (s_placed_opcode == `VTR_OPC_READ_REQ) begin
        data_reg <= {22'd0, s_placed_rslot};
      end else begin
        data_reg <= s_placed_msg_id;
      end
    end else if (start_dup) begin
      dup_reg         <= 1'b1;
      conn_reg        <= s_dup_conn;
      gen_reg         <= s_dup_gen;
      ack_flag_reg    <= 1'b1;
      ecn_reg         <= 1'b0;
      gap_changed_reg <= 1'b0;
      keep_reg        <= 1'b0;
    end
  end

  // STAGE A, AT THE LOCK RESPONSE
  wire [`VTR_RSP_W-1:0] rec_in;
  wire [     PSN_W-1:0] placed_in;
  wire [     PSN_W-1:0] shift_full;
  wire [     PSN_W-1:0] pos_full;
  wire [           6:0] shift_in;
  wire                  pos_ok;
  wire [     MAP_W-1:0] own_bit;
  wire                  own_end;
  wire                  own_rreq;
  wire                  rsp_take;

  assign rec_in = s_ctx_rsp_data[`VTR_RSP_W-1:0];
  assign placed_in = rec_in[`VTR_RSP_PLACED_PSN];
  assign shift_full = dup_reg ? {PSN_W{1'b0}} : snap_psn_reg - placed_in;
  assign pos_full = psn_reg - placed_in;
  // A snapshot behind the placed PSN cannot happen in order; treat it as no move.
  assign shift_in = shift_full[PSN_W-1] ? 7'd0 : (shift_full > MAP_SIZE) ? 7'd64 : shift_full[6:0];
  assign pos_ok = !dup_reg && (pos_full < MAP_SIZE);
  assign own_bit = pos_ok ? ({{(MAP_W - 1) {1'b0}}, 1'b1} << pos_full[5:0]) : {MAP_W{1'b0}};
  assign own_end = last_reg && (opcode_reg == `VTR_OPC_SEND || opcode_reg == `VTR_OPC_READ_RESP);
  assign own_rreq = (opcode_reg == `VTR_OPC_READ_REQ) ||
      (opcode_reg == `VTR_OPC_READ_RESP && last_reg);
  assign rsp_take = (state_reg == S_WAIT) && s_ctx_rsp_valid;

  reg [`VTR_RSP_W-1:0] rec_reg;
  reg [     MAP_W-1:0] end_m_reg;
  reg [     MAP_W-1:0] rreq_m_reg;
  reg [     MAP_W-1:0] out_mask_reg;
  reg [           6:0] shift_reg;
  reg                  own_out_reg;
  reg                  own_keep_reg;
  reg [           5:0] own_pos_reg;

  always @(posedge clk) begin
    if (rsp_take) begin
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

  // STAGE B
  wire    [MAP_W-1:0] out_end;
  wire    [MAP_W-1:0] out_rreq;
  reg     [      6:0] send_count;
  reg     [      6:0] resp_count;
  integer             bit_index;

  assign out_end  = end_m_reg & out_mask_reg;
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
      (snap_map_reg == {MAP_W{1'b0}});
  assign coalesce_next = (rec_reg[`VTR_RSP_COALESCE] == 8'hFF) ? 8'hFF :
      rec_reg[`VTR_RSP_COALESCE] + 8'd1;
  assign want_ack = dup_reg || ack_flag_reg || gap_changed_reg || map_turned ||
      (coalesce_next >= {1'b0, cfg_ack_coalesce});

  reg [`VTR_RSP_W-1:0] rec_next;
  always @* begin
    rec_next = rec_reg;
    if (!dup_reg) begin
      if (shift_reg != 7'd0) begin
        rec_next[`VTR_RSP_PLACED_PSN] = snap_psn_reg;
      end
      rec_next[`VTR_RSP_PLACED_MAP] = snap_map_reg;
      rec_next[`VTR_RSP_MSG_END] = end_m_reg >> shift_reg;
      rec_next[`VTR_RSP_READ_REQ] = rreq_m_reg >> shift_reg;
      rec_next[`VTR_RSP_RECV_SEQ] = rec_reg[`VTR_RSP_RECV_SEQ] + {9'd0, send_count};
      rec_next[`VTR_RSP_READ_DONE] = rec_reg[`VTR_RSP_READ_DONE] + {9'd0, resp_count};
      rec_next[`VTR_RSP_ECN_SEEN] = rec_reg[`VTR_RSP_ECN_SEEN] | ecn_reg;
      rec_next[`VTR_RSP_COALESCE] = want_ack ? 8'd0 : coalesce_next;
    end
    if (want_ack) begin
      rec_next[`VTR_RSP_ACK_QUEUED] = 1'b1;
    end
  end

  reg [`VTR_RSP_W-1:0] write_reg;
  reg                  push_ack_reg;
  reg                  push_drain_reg;
  reg [     MAP_W-1:0] drain_end_reg;
  reg [     MAP_W-1:0] drain_rreq_reg;

  always @(posedge clk) begin
    if (state_reg == S_CALC) begin
      write_reg      <= rec_next;
      push_ack_reg   <= want_ack && !rec_reg[`VTR_RSP_ACK_QUEUED];
      push_drain_reg <= |(out_end | out_rreq);
      drain_end_reg  <= out_end;
      drain_rreq_reg <= out_rreq;
    end
  end

  // CONTROL
  wire write_done;
  assign write_done = (state_reg == S_WRITE) && m_ctx_req_ready;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start_placed && s_placed_write_error) begin
            state_reg <= S_FAULT;
          end else if (start_placed || start_dup) begin
            state_reg <= S_LOCK;
          end
        end
        S_LOCK: begin
          if (m_ctx_req_ready) begin
            state_reg <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (s_ctx_rsp_valid) begin
            state_reg <= s_ctx_rsp_mismatch ? S_IDLE : S_CALC;
          end
        end
        S_CALC:  state_reg <= S_WRITE;
        S_WRITE: begin
          if (m_ctx_req_ready) begin
            state_reg <= S_IDLE;
          end
        end
        S_FAULT: begin
          if (fault_take) begin
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  assign m_ctx_req_valid = (state_reg == S_LOCK) || (state_reg == S_WRITE);
  assign m_ctx_req_op = (state_reg == S_WRITE) ? `VTR_CTX_OP_WRITEBACK : `VTR_CTX_OP_LOCK;
  assign m_ctx_req_rec = `VTR_CTX_REC_RSP;
  assign m_ctx_req_conn = conn_reg;
  assign m_ctx_req_gen = gen_reg;
  assign m_ctx_req_data = {{(512 - `VTR_RSP_W) {1'b0}}, write_reg};
  assign s_ctx_rsp_ready = state_reg == S_WAIT;

  assign m_ack_valid = write_done && push_ack_reg;
  assign m_ack_conn = conn_reg;
  assign m_ack_gen = gen_reg;

  // PENDING TABLE
  // Message ends and read requests placed above the placed PSN keep their
  // length, slot or read sequence here until the placed PSN passes them.
  reg     [PEND_DEPTH-1:0] pend_valid_reg;
  reg     [    CONN_W-1:0] pend_conn_reg   [0:PEND_DEPTH-1];
  reg     [`VTR_GEN_W-1:0] pend_gen_reg    [0:PEND_DEPTH-1];
  reg     [     PSN_W-1:0] pend_psn_reg    [0:PEND_DEPTH-1];
  reg     [          31:0] pend_data_reg   [0:PEND_DEPTH-1];
  reg     [   PEND_AW-1:0] pend_free_index;
  reg     [   PEND_AW-1:0] pend_hit_index;
  reg                      pend_hit;
  wire                     pend_insert;
  wire                     pend_remove;
  wire    [    CONN_W-1:0] look_conn;
  wire    [`VTR_GEN_W-1:0] look_gen;
  wire    [     PSN_W-1:0] look_psn;
  integer                  entry;

  assign pend_full   = &pend_valid_reg;
  assign pend_insert = write_done && own_keep_reg;

  // RESERVATIONS
  // Admission takes an entry for every packet that will need one, and the
  // entry is spent when that packet is applied or dropped here. With every
  // such packet reserved, the fence exit never waits for the table.
  reg  [PEND_CW-1:0] pend_used;
  wire               event_end;

  always @* begin
    pend_used = {PEND_CW{1'b0}};
    for (entry = 0; entry < PEND_DEPTH; entry = entry + 1) begin
      pend_used = pend_used + {{(PEND_CW - 1) {1'b0}}, pend_valid_reg[entry]};
    end
  end

  assign pend_free = enable && ({1'b0, pend_used} + {1'b0, reserved_reg} < PEND_LIMIT);
  assign event_end = !dup_reg && (write_done || (rsp_take && s_ctx_rsp_mismatch) || fault_take);

  always @(posedge clk) begin
    if (rst) begin
      reserved_reg <= {PEND_CW{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {{(PEND_CW - 1) {1'b0}}, pend_reserve && pend_free} -
          {{(PEND_CW - 1) {1'b0}}, event_end && keep_reg && (reserved_reg != {PEND_CW{1'b0}})};
    end
  end

  // CONNECTION COMMANDS
  wire [PEND_DEPTH-1:0] pend_kill;
  genvar kill_index;
  generate
    for (kill_index = 0; kill_index < PEND_DEPTH; kill_index = kill_index + 1) begin : g_kill
      assign pend_kill[kill_index] = kill && pend_conn_reg[kill_index] == hold_conn;
    end
  endgenerate

  always @* begin
    pend_free_index = {PEND_AW{1'b0}};
    for (entry = PEND_DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (!pend_valid_reg[entry]) begin
        pend_free_index = entry[PEND_AW-1:0];
      end
    end
  end

  always @* begin
    pend_hit = 1'b0;
    pend_hit_index = {PEND_AW{1'b0}};
    for (entry = 0; entry < PEND_DEPTH; entry = entry + 1) begin
      if (pend_valid_reg[entry] && pend_conn_reg[entry] == look_conn &&
          pend_gen_reg[entry] == look_gen && pend_psn_reg[entry] == look_psn) begin
        pend_hit = 1'b1;
        pend_hit_index = entry[PEND_AW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (pend_insert) begin
      pend_conn_reg[pend_free_index] <= conn_reg;
      pend_gen_reg[pend_free_index]  <= gen_reg;
      pend_psn_reg[pend_free_index]  <= psn_reg;
      pend_data_reg[pend_free_index] <= data_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= {PEND_DEPTH{1'b0}};
    end else begin
      pend_valid_reg <= pend_valid_reg & ~pend_kill;
      if (pend_remove) begin
        pend_valid_reg[pend_hit_index] <= 1'b0;
      end
      if (pend_insert) begin
        pend_valid_reg[pend_free_index] <= 1'b1;
      end
    end
  end

  // TIMER RESTARTS
  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_restart_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (write_done && !dup_reg && opcode_reg == `VTR_OPC_READ_RESP),
      .s_ready    (restart_space),
      .s_data     (conn_reg),
      .m_valid    (m_restart_valid),
      .m_ready    (m_restart_ready),
      .m_data     (m_restart_conn),
      .count      (),
      .almost_full()
  );

  // DRAIN QUEUE
  wire               drain_in_valid;
  wire [DRAIN_W-1:0] drain_in_data;
  wire               drain_out_valid;
  wire               drain_out_ready;
  wire [DRAIN_W-1:0] drain_out_data;

  assign drain_in_valid = write_done && push_drain_reg;
  assign drain_in_data = {
    conn_reg,
    gen_reg,
    rec_reg[`VTR_RSP_PLACED_PSN],
    drain_end_reg,
    drain_rreq_reg,
    rec_reg[`VTR_RSP_RECV_SEQ],
    rec_reg[`VTR_RSP_READ_DONE],
    own_out_reg,
    own_pos_reg,
    data_reg
  };

  vtr_fifo #(
      .WIDTH  (DRAIN_W),
      .DEPTH  (4),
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
      .count      (),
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
  assign pick_data = (d_own_out && d_own_pos == pick) ? d_own_data : pend_data_reg[pend_hit_index];

  // A drained entry of a connection under a command is discarded whole,
  // because the command frees its pending entries.
  wire d_live;
  wire d_discard;
  assign d_discard = drain_out_valid && hold && d_conn == hold_conn;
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
  assign resp_match = pick_data[SEQ_W-1:0] == read_expect;

  assign m_rdesc_consume_valid = is_send_end;
  assign m_rdesc_consume_conn = d_conn;
  assign m_rdesc_consume_gen = d_gen;
  assign m_rdesc_consume_seq = d_recv_base + recv_step_reg;
  assign m_rdesc_consume_byte_count = pick_data;

  assign m_rwork_activate_valid = is_read_req;
  assign m_rwork_activate_conn = d_conn;
  assign m_rwork_activate_gen = d_gen;
  assign m_rwork_activate_rslot = pick_data[9:0];

  assign m_rdone_valid = is_resp_end && resp_match;
  assign m_rdone_conn = d_conn;
  assign m_rdone_gen = d_gen;

  // Fault channel: host write errors first, then read sequence mismatches.
  // A fault is offered only while its copy for the register block has room.
  // Nothing else fills that queue, so the offer never drops once made.
  wire error_space;
  assign mismatch_fault = is_resp_end && !resp_match && error_space;
  assign m_rfault_valid = error_space && ((state_reg == S_FAULT) || mismatch_fault);
  assign m_rfault_conn = (state_reg == S_FAULT) ? conn_reg : d_conn;
  assign m_rfault_gen = (state_reg == S_FAULT) ? gen_reg : d_gen;
  assign m_rfault_status = (state_reg == S_FAULT) ? `VTR_ST_HOST_ERROR : `VTR_ST_REMOTE_INVALID;
  assign fault_take = (state_reg == S_FAULT) && m_rfault_ready && error_space;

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

  assign step = (is_send_end && m_rdesc_consume_ready) ||
      (is_read_req && m_rwork_activate_ready) ||
      (is_resp_end && resp_match && m_rdone_ready) ||
      (mismatch_fault && m_rfault_ready && (state_reg != S_FAULT));
  assign last_step = step && ((left_bits & ~(({{(MAP_W - 1) {1'b0}}, 1'b1}) << pick)) == 0);
  assign drain_out_ready = last_step || d_discard;
  assign quiet = (state_reg == S_IDLE) && !drain_out_valid;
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
