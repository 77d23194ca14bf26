// Requester record update pipeline, header and hand-off.
`include "vtr_defs.vh"

module vtr_tx_update #(
    parameter ENTRY_W = 4,
    parameter PTR_W   = ENTRY_W + 1
) (
    input wire clk,
    input wire rst,

    // Global registers
    input wire [ 47:0] local_mac,
    input wire [ 31:0] local_ip4,
    input wire [127:0] local_ip6,
    input wire [ 15:0] udp_port,

    // Entry at the issue pointer, its size known
    input  wire             s_valid,
    input  wire [      1:0] s_kind,
    output wire [PTR_W-1:0] issue_ptr,

    // Oldest entry
    input wire hand_checked,   // transmit check answered
    input wire hand_reported,
    input wire hand_refused,

    // Entry whose lock answer is taken next
    output wire [   ENTRY_W-1:0] answer_index,
    input  wire                  answer_rtx,
    input  wire                  answer_take,
    input  wire [`VTR_PSN_W-1:0] answer_psn,
    input  wire                  answer_first,
    input  wire                  answer_last,
    input  wire [          31:0] answer_offset,
    input  wire [          12:0] answer_payload,
    input  wire                  answer_read_response,
    input  wire [           7:0] answer_desc_opcode,

    // Entry in the writeback stage
    output wire [       ENTRY_W-1:0] write_index,
    input  wire                      write_ipv6,
    input  wire [              23:0] write_remote_conn,
    input  wire [              47:0] write_remote_mac,
    input  wire [              15:0] write_sport,
    input  wire [             127:0] write_remote_ip,
    input  wire [`VTR_MSG_SEQ_W-1:0] write_msg_id,
    input  wire [              31:0] write_length,
    input  wire [              63:0] write_laddr,
    input  wire [              31:0] write_lkey,
    input  wire [              63:0] write_raddr,
    input  wire [              31:0] write_rkey,

    // Lock, writeback and release of requester records
    output wire                     m_ctx_valid,
    input  wire                     m_ctx_ready,
    output wire [`VTR_CTX_OP_W-1:0] m_ctx_op,
    output wire [      ENTRY_W-1:0] m_ctx_index,
    output wire [            511:0] m_ctx_data,
    output wire                     m_write_valid,
    input  wire                     m_write_ready,
    output wire [`VTR_CTX_OP_W-1:0] m_write_op,
    output wire [            511:0] m_write_data,
    input  wire                     s_ctx_valid,
    output wire                     s_ctx_ready,
    input  wire [            511:0] s_ctx_data,
    input  wire                     s_ctx_mismatch,

    output wire               written,        // writeback or release taken
    output wire [ENTRY_W-1:0] written_index,
    output wire [        3:0] held_count,     // written back, not yet handed off
    output wire               done,           // oldest entry finished

    // Outputs of the oldest entry
    output wire m_arm_valid,
    input  wire m_arm_ready,

    output wire m_fault_valid,
    input  wire m_fault_ready,

    output wire          m_pkt_valid,
    input  wire          m_pkt_ready,
    output wire [1023:0] m_pkt_header,
    output wire [   6:0] m_pkt_header_bytes
);

  localparam [1:0] KIND_SEND = 2'd0;

  localparam ENTRY_COUNT = 1 << ENTRY_W;
  // Eight packets can be written back behind a page walk before a lock
  // waits for a credit, which covers 1 KiB frames at 62.5 Gb/s of one
  // connection through a walk at 1 us host latency.
  localparam OUT_DEPTH = 8;  // entries between issue and hand-off
  localparam [3:0] CREDIT_LIMIT = OUT_DEPTH;
  localparam OUT_FLAG_W = 7 + 2;

  localparam BITMAP_W = `VTR_BITMAP_W;
  localparam PSN_W = `VTR_PSN_W;

  // ISSUE
  // Every entry takes one of OUT_DEPTH credits from issue to hand-off, and
  // the output queue has as many places, so a locked record never waits for
  // the pacer or the packet queue before its writeback.
  reg  [  PTR_W-1:0] issue_ptr_reg;
  reg  [  PTR_W-1:0] answer_ptr_reg;
  reg  [        3:0] credit_used_reg;
  reg  [        1:0] kind_mem        [0:ENTRY_COUNT-1];
  wire [ENTRY_W-1:0] issue_index;
  wire               credit_ok;
  wire               lock_offer;
  wire               lock_take;
  wire               issue_take;
  wire               out_pop;

  assign issue_ptr   = issue_ptr_reg;
  assign issue_index = issue_ptr_reg[ENTRY_W-1:0];
  assign credit_ok   = credit_used_reg < CREDIT_LIMIT;

  // STAGE REGISTERS
  reg                      measure_valid_reg;
  reg  [      ENTRY_W-1:0] measure_index_reg;
  reg  [              1:0] measure_kind_reg;
  reg                      measure_mismatch_reg;
  reg  [   `VTR_REQ_W-1:0] measure_record_reg;
  reg                      measure_rtx_reg;
  reg                      measure_take_reg;
  reg  [        PSN_W-1:0] measure_psn_reg;
  reg                      measure_first_reg;
  reg                      measure_last_reg;
  reg  [             31:0] measure_offset_reg;
  reg  [             12:0] measure_payload_reg;
  reg                      measure_read_response_reg;
  reg  [              7:0] measure_desc_opcode_reg;
  reg  [        PSN_W-1:0] position_reg;
  reg  [        PSN_W-1:0] locked_outstanding_reg;
  reg  [        PSN_W-1:0] outstanding_after_reg;

  reg                      write_valid_reg;
  reg  [      ENTRY_W-1:0] write_index_reg;
  reg                      write_op_needed_reg;  // a writeback or release is due
  reg  [`VTR_CTX_OP_W-1:0] write_op_reg;
  reg  [   `VTR_REQ_W-1:0] write_record_reg;
  reg                      write_pkt_reg;
  reg                      write_arm_reg;
  reg                      write_ack_req_reg;
  reg  [        PSN_W-1:0] write_psn_reg;
  reg                      write_first_reg;
  reg                      write_last_reg;
  reg  [             31:0] write_offset_reg;
  reg  [             12:0] write_payload_reg;
  reg                      write_read_response_reg;
  reg  [              7:0] write_desc_opcode_reg;

  // STORE PORTS
  // Locks go to the request port and are held there until taken. Writebacks
  // and releases go to the writeback port, so a held lock never delays the
  // writeback of the packet ahead. A new lock waits while a writeback is due
  // and goes out in the cycle that the answer is taken, which sets one packet
  // every three cycles.
  wire                     write_take;
  wire                     write_ready;
  wire                     measure_ready;
  reg                      lock_hold_reg;
  reg                      lock_unanswered_reg;
  wire                     lock_answer;
  wire                     lock_waiting;

  assign lock_waiting = lock_unanswered_reg && !lock_answer;
  assign lock_offer = lock_hold_reg || (!write_op_needed_reg && !lock_waiting &&
      s_valid && (s_kind == KIND_SEND) && credit_ok);
  assign m_ctx_valid = lock_offer;
  assign m_ctx_op = `VTR_CTX_OP_LOCK;
  assign m_ctx_index = issue_index;
  assign m_ctx_data = 512'd0;
  assign m_write_valid = write_op_needed_reg;
  assign m_write_op = write_op_reg;
  assign m_write_data = {{(512 - `VTR_REQ_W) {1'b0}}, write_record_reg};

  assign lock_take = lock_offer && m_ctx_ready;
  assign write_take = write_op_needed_reg && m_write_ready;
  assign issue_take = lock_take || (!lock_hold_reg && s_valid && (s_kind != KIND_SEND) &&
      credit_ok);

  assign written = write_take;
  assign written_index = write_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      lock_hold_reg       <= 1'b0;
      lock_unanswered_reg <= 1'b0;
    end else begin
      lock_hold_reg <= lock_offer && !m_ctx_ready;
      if (lock_take) begin
        lock_unanswered_reg <= 1'b1;
      end else if (lock_answer) begin
        lock_unanswered_reg <= 1'b0;
      end
    end
  end

  // LOCK ANSWERS
  // Entries leave for the measure stage in issue order. An entry with no lock
  // passes without an answer.
  wire       answer_pending;
  wire [1:0] answer_kind;
  wire       answer_move;

  assign answer_index = answer_ptr_reg[ENTRY_W-1:0];
  assign answer_pending = answer_ptr_reg != issue_ptr_reg;
  assign answer_kind = kind_mem[answer_index];
  assign answer_move = answer_pending && measure_ready && (answer_kind != KIND_SEND || s_ctx_valid);
  assign s_ctx_ready = answer_pending && measure_ready && (answer_kind == KIND_SEND);
  assign lock_answer = s_ctx_valid && s_ctx_ready;

  // The write stage is left by its writeback, so the ready chain does not
  // depend on the store's ready.
  assign write_ready = !write_valid_reg || !write_op_needed_reg;
  assign measure_ready = !measure_valid_reg || write_ready;

  always @(posedge clk) begin
    if (rst) begin
      issue_ptr_reg   <= {PTR_W{1'b0}};
      answer_ptr_reg  <= {PTR_W{1'b0}};
      credit_used_reg <= 4'd0;
    end else begin
      if (issue_take) begin
        issue_ptr_reg <= issue_ptr_reg + 1'b1;
      end
      if (answer_move) begin
        answer_ptr_reg <= answer_ptr_reg + 1'b1;
      end
      credit_used_reg <= credit_used_reg + {3'd0, issue_take} - {3'd0, out_pop};
    end

    if (issue_take) begin
      kind_mem[issue_index] <= s_kind;
    end
  end

  // MEASURE
  // The distances from the locked una are taken from the lock answer as it
  // arrives, ahead of the bitmap updates that use them.
  wire [`VTR_REQ_W-1:0] answer_record;
  wire [     PSN_W-1:0] answer_una;
  wire [     PSN_W-1:0] answer_next;
  wire [     PSN_W-1:0] answer_next_after;

  assign answer_record = s_ctx_data[`VTR_REQ_W-1:0];
  assign answer_una = answer_record[`VTR_REQ_UNA_PSN];
  assign answer_next = answer_record[`VTR_REQ_NEXT_PSN];
  assign answer_next_after = answer_next + {{(PSN_W - 1) {1'b0}}, !answer_rtx};

  always @(posedge clk) begin
    if (rst) begin
      measure_valid_reg <= 1'b0;
    end else if (measure_ready) begin
      measure_valid_reg <= answer_move;
    end

    if (answer_move) begin
      measure_index_reg         <= answer_index;
      measure_kind_reg          <= answer_kind;
      measure_mismatch_reg      <= (answer_kind == KIND_SEND) && s_ctx_mismatch;
      measure_record_reg        <= answer_record;
      measure_rtx_reg           <= answer_rtx;
      measure_take_reg          <= answer_take;
      measure_psn_reg           <= answer_psn;
      measure_first_reg         <= answer_first;
      measure_last_reg          <= answer_last;
      measure_offset_reg        <= answer_offset;
      measure_payload_reg       <= answer_payload;
      measure_read_response_reg <= answer_read_response;
      measure_desc_opcode_reg   <= answer_desc_opcode;
      position_reg              <= (answer_rtx ? answer_psn : answer_next) - answer_una;
      locked_outstanding_reg    <= answer_next - answer_una;
      outstanding_after_reg     <= answer_next_after - answer_una;
    end
  end

  // LOCKED RECORD UPDATE
  wire [  BITMAP_W-1:0] locked_holes;
  wire [  BITMAP_W-1:0] position_bit;
  wire                  still_hole;
  wire                  faulted;
  wire                  rnr_wait;
  wire                  read_request;
  wire [     PSN_W-1:0] next_after;
  wire [  BITMAP_W-1:0] holes_after;
  wire                  send_packet;
  reg  [`VTR_REQ_W-1:0] record_next;

  assign faulted = measure_record_reg[`VTR_REQ_FAULTED];
  assign rnr_wait = measure_record_reg[`VTR_REQ_RNR_WAIT];
  assign read_request = !measure_read_response_reg &&
      (measure_desc_opcode_reg == `VTR_SDESC_OP_READ);
  assign locked_holes = measure_record_reg[`VTR_REQ_HOLES];
  assign position_bit = {{(BITMAP_W - 1) {1'b0}}, 1'b1} << position_reg[5:0];
  assign still_hole = (position_reg < locked_outstanding_reg) && (position_reg < `VTR_WINDOW) &&
      |(locked_holes & position_bit);
  assign next_after = measure_record_reg[`VTR_REQ_NEXT_PSN] +
      {{(PSN_W - 1) {1'b0}}, !measure_rtx_reg};
  assign holes_after = measure_rtx_reg ? (locked_holes & ~position_bit) : locked_holes;

  // A connection that the ACK engine has moved to error sends nothing more.
  // The work-queue fetch flushes its messages as soon as the fault is
  // raised, which can be long before the register block writes the error
  // state that the snapshot checks.
  // An RNR NAK applied after the snapshot is seen here. The ACK engine marks
  // [p, N) only when it applies the NAK, so a packet that took its PSN now
  // would never be sent again. It is released unsent and keeps its place,
  // and the wake-up at the end of the wait releases the connection again.
  assign send_packet = (measure_kind_reg == KIND_SEND) && !measure_mismatch_reg && !faulted &&
      !rnr_wait && (!measure_rtx_reg || still_hole);

  always @* begin
    record_next = measure_record_reg;
    if (measure_rtx_reg) begin
      record_next[`VTR_REQ_HOLES] = holes_after;
      record_next[`VTR_REQ_RETRANSMITTED] = measure_record_reg[`VTR_REQ_RETRANSMITTED] |
          position_bit;
    end else begin
      record_next[`VTR_REQ_NEXT_PSN] = next_after;
      if (measure_first_reg) begin
        record_next[`VTR_REQ_MSG_START] = measure_record_reg[`VTR_REQ_MSG_START] | position_bit;
      end
      if (measure_take_reg) begin
        record_next[`VTR_REQ_TX_MSG_SEQ] = measure_record_reg[`VTR_REQ_TX_MSG_SEQ] + 1'b1;
        if (!measure_read_response_reg && measure_desc_opcode_reg == `VTR_SDESC_OP_SEND) begin
          record_next[`VTR_REQ_SEND_SEQ] = measure_record_reg[`VTR_REQ_SEND_SEQ] + 1'b1;
        end
        if (read_request) begin
          record_next[`VTR_REQ_READ_SEQ] = measure_record_reg[`VTR_REQ_READ_SEQ] + 1'b1;
        end
      end
      record_next[`VTR_REQ_CUR_OFFSET] = measure_last_reg ? 32'd0 :
          measure_offset_reg + {19'd0, measure_payload_reg};
      record_next[`VTR_REQ_CUR_VALID] = !measure_last_reg;
    end
    record_next[`VTR_REQ_CUR_RTX] = measure_rtx_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg     <= 1'b0;
      write_op_needed_reg <= 1'b0;
    end else if (write_ready) begin
      write_valid_reg <= measure_valid_reg;
      write_op_needed_reg <= measure_valid_reg && (measure_kind_reg == KIND_SEND) &&
          !measure_mismatch_reg;
    end else if (write_take) begin
      write_valid_reg     <= 1'b0;
      write_op_needed_reg <= 1'b0;
    end

    if (write_ready && measure_valid_reg) begin
      write_index_reg <= measure_index_reg;
      write_op_reg <= send_packet ? `VTR_CTX_OP_WRITEBACK : `VTR_CTX_OP_RELEASE;
      write_record_reg <= record_next;
      write_pkt_reg <= send_packet;
      write_arm_reg <= send_packet && !measure_rtx_reg && (locked_outstanding_reg == {PSN_W{1'b0}});
      write_ack_req_reg <= measure_last_reg || measure_rtx_reg ||
          (outstanding_after_reg == `VTR_WINDOW);
      write_psn_reg           <= measure_psn_reg;
      write_first_reg         <= measure_first_reg;
      write_last_reg          <= measure_last_reg;
      write_offset_reg        <= measure_offset_reg;
      write_payload_reg       <= measure_payload_reg;
      write_read_response_reg <= measure_read_response_reg;
      write_desc_opcode_reg   <= measure_desc_opcode_reg;
    end
  end

  assign write_index = write_index_reg;

  // HEADER
  wire [`VTR_OPC_W-1:0] opcode;
  wire                  write_read_request;
  wire [ `VTR_TH_W-1:0] transport;
  wire [           7:0] flags;
  wire                  keyed;
  wire [        1023:0] header_beats;
  wire [           6:0] header_bytes;

  assign write_read_request = !write_read_response_reg &&
      (write_desc_opcode_reg == `VTR_SDESC_OP_READ);
  assign opcode = write_read_response_reg ? `VTR_OPC_READ_RESP :
      (write_desc_opcode_reg == `VTR_SDESC_OP_SEND) ? `VTR_OPC_SEND :
      (write_desc_opcode_reg == `VTR_SDESC_OP_WRITE) ? `VTR_OPC_WRITE : `VTR_OPC_READ_REQ;
  assign keyed = (opcode != `VTR_OPC_SEND);
  assign flags = {write_ack_req_reg, 1'b0, 1'b0, write_last_reg, write_first_reg, 3'b000};
  assign transport = {
    opcode,
    flags,
    8'h00,
    16'h0000,
    write_remote_conn,
    8'h00,
    write_psn_reg,
    16'h0000,
    write_msg_id,
    write_offset_reg,
    write_length,
    keyed ? write_rkey : 32'd0,
    keyed ? write_raddr : 64'd0,
    8'h00,
    24'd0,
    64'd0
  };

  vtr_tx_header u_header (
      .ipv6         (write_ipv6),
      .local_mac    (local_mac),
      .remote_mac   (write_remote_mac),
      .local_ip4    (local_ip4),
      .local_ip6    (local_ip6),
      .remote_ip    (write_remote_ip),
      .udp_sport    (write_sport),
      .udp_dport    (udp_port),
      .ecn          (`VTR_ECN_ECT0),
      .th           (transport),
      .extra_valid  (write_read_request),
      .extra        ({write_lkey, 32'd0, write_laddr}),
      .payload_bytes(write_payload_reg),
      .beats        (header_beats),
      .header_bytes (header_bytes),
      .udp_length   ()
  );


  // OUTPUT QUEUE
  // Headers wait in a RAM queue and their flags in a flop queue beside it.
  // Both take and pop every entry together. The RAM queue's bypass gives it
  // the flop queue's valid timing, which keeps the two in step.
  wire                  write_leave;
  wire                  out_valid;
  wire [OUT_FLAG_W-1:0] out_flags;
  wire                  out_pkt;
  wire                  out_arm;
  wire [           6:0] out_header_bytes;
  wire [        1023:0] out_header;
  wire                  out_room;

  assign write_leave = write_valid_reg && (!write_op_needed_reg || write_take);

  vtr_fifo #(
      .WIDTH  (OUT_FLAG_W),
      .DEPTH  (OUT_DEPTH),
      .STORAGE("FLOP")
  ) u_out_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(write_leave),
      .s_ready(out_room),
      .s_data({write_pkt_reg, write_arm_reg, header_bytes}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data(out_flags),
      .count(),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (1024),
      .DEPTH  (OUT_DEPTH),
      .STORAGE("RAM"),
      .BYPASS (1)
  ) u_header_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(write_leave),
      .s_ready(),
      .s_data(header_beats),
      .m_valid(),
      .m_ready(out_pop),
      .m_data(out_header),
      .count(),
      .almost_full()
  );

  assign {out_pkt, out_arm, out_header_bytes} = out_flags;

  // HAND-OFF
  // The packet and its timer arm go out once the entry is reported and its
  // check answered. A packet whose check was refused raises a fault instead.
  reg arm_sent_reg;
  reg pkt_sent_reg;
  reg fault_sent_reg;
  reg [3:0] held_count_reg;
  wire hand_ready;
  wire hand_send;
  wire hand_fault;
  wire arm_take;
  wire pkt_take;
  wire fault_take;

  assign hand_ready = out_valid && hand_checked && hand_reported;
  assign hand_send = out_pkt && !hand_refused;
  assign hand_fault = out_pkt && hand_refused;

  assign m_arm_valid = hand_ready && hand_send && out_arm && !arm_sent_reg;
  assign m_pkt_valid = hand_ready && hand_send && !pkt_sent_reg;
  assign m_fault_valid = hand_ready && hand_fault && !fault_sent_reg;
  assign m_pkt_header = out_header;
  assign m_pkt_header_bytes = out_header_bytes;

  assign arm_take = m_arm_valid && m_arm_ready;
  assign pkt_take = m_pkt_valid && m_pkt_ready;
  assign fault_take = m_fault_valid && m_fault_ready;

  assign out_pop = hand_ready && (!hand_send || !out_arm || arm_sent_reg || arm_take) &&
      (!hand_send || pkt_sent_reg || pkt_take) && (!hand_fault || fault_sent_reg || fault_take);
  assign done = out_pop;
  assign held_count = held_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      arm_sent_reg   <= 1'b0;
      pkt_sent_reg   <= 1'b0;
      fault_sent_reg <= 1'b0;
      held_count_reg <= 4'd0;
    end else begin
      if (out_pop) begin
        arm_sent_reg   <= 1'b0;
        pkt_sent_reg   <= 1'b0;
        fault_sent_reg <= 1'b0;
      end else begin
        arm_sent_reg   <= arm_sent_reg || arm_take;
        pkt_sent_reg   <= pkt_sent_reg || pkt_take;
        fault_sent_reg <= fault_sent_reg || fault_take;
      end
      held_count_reg <= held_count_reg + {3'd0, write_leave && write_pkt_reg} -
          {3'd0, pkt_take || (out_pop && hand_fault)};
    end
  end

endmodule
