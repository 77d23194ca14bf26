// Front of receive admission: header checks and receive descriptor lookups, several in flight.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_admit_front #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter ADDR_W = 9,  // ingress beat address
    parameter DESC_DEPTH = 4,  // packets and descriptor answers held behind S1, power of two
    parameter CONN_W = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire enable,

    // PARSED PACKETS
    input  wire                     s_pkt_valid,
    output wire                     s_pkt_ready,
    input  wire [       CONN_W-1:0] s_pkt_conn,
    input  wire [   `VTR_GEN_W-1:0] s_pkt_gen,
    input  wire [   `VTR_OPC_W-1:0] s_pkt_opcode,
    input  wire [              7:0] s_pkt_flags,
    input  wire [   `VTR_PSN_W-1:0] s_pkt_psn,
    input  wire [`VTR_MSG_ID_W-1:0] s_pkt_msg_id,
    input  wire [   `VTR_LEN_W-1:0] s_pkt_offset,
    input  wire [   `VTR_LEN_W-1:0] s_pkt_msg_len,
    input  wire [   `VTR_KEY_W-1:0] s_pkt_key,
    input  wire [  `VTR_ADDR_W-1:0] s_pkt_vaddr,
    input  wire                     s_pkt_ecn_ce,
    input  wire [             12:0] s_pkt_payload_len,
    input  wire [       ADDR_W-1:0] s_pkt_payload_beat,
    input  wire [              5:0] s_pkt_payload_byte,
    input  wire [              6:0] s_pkt_frame_beats,
    input  wire [   `VTR_KEY_W-1:0] s_pkt_sink_key,
    input  wire [  `VTR_ADDR_W-1:0] s_pkt_sink_vaddr,
    input  wire                     s_pkt_read_unmatched,

    // CONNECTION TABLE
    output wire                       conn_re,
    output wire [         CONN_W-1:0] conn_addr,
    input  wire [`VTR_PLC_CONN_W-1:0] conn_data,

    // RECEIVE DESCRIPTOR LOOKUP
    output wire                      m_rdesc_valid,
    input  wire                      m_rdesc_ready,
    output wire [        CONN_W-1:0] m_rdesc_conn,
    output wire [    `VTR_GEN_W-1:0] m_rdesc_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_rdesc_seq,
    input  wire                      s_rdesc_valid,
    output wire                      s_rdesc_ready,
    input  wire                      s_rdesc_hit,
    input  wire [   `VTR_ADDR_W-1:0] s_rdesc_addr,
    input  wire [    `VTR_KEY_W-1:0] s_rdesc_key,
    input  wire [    `VTR_LEN_W-1:0] s_rdesc_length,

    // CHECKED PACKETS, WITH THE DESCRIPTOR OF A SEND
    output wire                     m_valid,
    input  wire                     m_ready,
    output wire [       CONN_W-1:0] m_conn,
    output wire [   `VTR_GEN_W-1:0] m_gen,
    output wire [   `VTR_OPC_W-1:0] m_opcode,
    output wire [              7:0] m_flags,
    output wire [   `VTR_PSN_W-1:0] m_psn,
    output wire [`VTR_MSG_ID_W-1:0] m_msg_id,
    output wire [   `VTR_LEN_W-1:0] m_offset,
    output wire [   `VTR_LEN_W-1:0] m_msg_len,
    output wire [   `VTR_KEY_W-1:0] m_key,
    output wire [  `VTR_ADDR_W-1:0] m_vaddr,
    output wire                     m_ecn,
    output wire [             12:0] m_len,
    output wire [       ADDR_W-1:0] m_beat,
    output wire [              5:0] m_byte,
    output wire [              6:0] m_frame_beats,
    output wire [   `VTR_KEY_W-1:0] m_sink_key,
    output wire [  `VTR_ADDR_W-1:0] m_sink_vaddr,
    output wire [    `VTR_PD_W-1:0] m_pd,
    output wire                     m_invalid,
    output wire                     m_desc_hit,
    output wire [  `VTR_ADDR_W-1:0] m_desc_addr,
    output wire [   `VTR_KEY_W-1:0] m_desc_key,
    output wire [   `VTR_LEN_W-1:0] m_desc_length
);

  localparam COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam PKT_W = CONN_W + `VTR_GEN_W + `VTR_OPC_W + 8 + `VTR_PSN_W + `VTR_MSG_ID_W +
      `VTR_LEN_W + `VTR_LEN_W + `VTR_KEY_W + `VTR_ADDR_W + 1 + 13 + ADDR_W + 6 + 7 + `VTR_KEY_W +
      `VTR_ADDR_W + `VTR_PD_W + 1;
  localparam DESC_W = 1 + `VTR_ADDR_W + `VTR_KEY_W + `VTR_LEN_W;

  // ==========================================================================
  // S1: HEADER CHECKS AND DESCRIPTOR REQUEST
  // ==========================================================================

  reg                        s1_valid_reg;
  reg                        s1_fresh_reg;
  reg  [         CONN_W-1:0] s1_conn_reg;
  reg  [     `VTR_GEN_W-1:0] s1_gen_reg;
  reg  [     `VTR_OPC_W-1:0] s1_opcode_reg;
  reg  [                7:0] s1_flags_reg;
  reg  [     `VTR_PSN_W-1:0] s1_psn_reg;
  reg  [  `VTR_MSG_ID_W-1:0] s1_msg_id_reg;
  reg  [     `VTR_LEN_W-1:0] s1_offset_reg;
  reg  [     `VTR_LEN_W-1:0] s1_msg_len_reg;
  reg  [     `VTR_KEY_W-1:0] s1_key_reg;
  reg  [    `VTR_ADDR_W-1:0] s1_vaddr_reg;
  reg                        s1_ecn_reg;
  reg  [               12:0] s1_len_reg;
  reg  [         ADDR_W-1:0] s1_beat_reg;
  reg  [                5:0] s1_byte_reg;
  reg  [                6:0] s1_frame_beats_reg;
  reg  [     `VTR_KEY_W-1:0] s1_sink_key_reg;
  reg  [    `VTR_ADDR_W-1:0] s1_sink_vaddr_reg;
  reg                        s1_read_unmatched_reg;
  reg  [`VTR_PLC_CONN_W-1:0] s1_conn_data_reg;
  reg                        s1_sent_reg;  // descriptor request taken

  wire                       s1_take;
  wire                       s1_advance;
  wire                       pkt_fire;
  wire [`VTR_PLC_CONN_W-1:0] s1_conn_data;
  wire                       s1_send;
  wire                       s1_read_req;
  wire                       s1_data_op;
  wire [               12:0] mtu_bytes;
  wire [       `VTR_LEN_W:0] s1_reach;
  wire                       s1_offset_misaligned;
  wire                       s1_invalid;
  wire                       s1_request;
  wire                       s1_requested;
  wire                       packet_space;
  wire                       desc_credit;

  assign s1_take = enable && (!s1_valid_reg || s1_advance);
  assign s_pkt_ready = s1_take;
  assign pkt_fire = s_pkt_valid && s_pkt_ready;
  assign conn_re = pkt_fire;
  assign conn_addr = s_pkt_conn;

  assign s1_conn_data = s1_fresh_reg ? conn_data : s1_conn_data_reg;
  assign s1_send = (s1_opcode_reg == `VTR_OPC_SEND);
  assign s1_read_req = (s1_opcode_reg == `VTR_OPC_READ_REQ);
  assign s1_data_op = s1_send || (s1_opcode_reg == `VTR_OPC_WRITE) ||
      (s1_opcode_reg == `VTR_OPC_READ_RESP);
  assign mtu_bytes = 13'd1024 << s1_conn_data[`VTR_PLC_CONN_MTU];
  assign s1_reach = {1'b0, s1_offset_reg} + {20'd0, s1_len_reg};
  assign s1_offset_misaligned = (s1_offset_reg[9:0] != 10'd0) ||
      ((s1_conn_data[`VTR_PLC_CONN_MTU] != `VTR_MTU_1K) && s1_offset_reg[10]) ||
      ((s1_conn_data[`VTR_PLC_CONN_MTU] == `VTR_MTU_4K) && s1_offset_reg[11]);
  assign s1_invalid = s1_read_req ? s1_msg_len_reg[31] :
      (!s1_data_op || ((s1_opcode_reg == `VTR_OPC_READ_RESP) && s1_read_unmatched_reg) ||
       (s1_len_reg > mtu_bytes) ||
       (!s1_flags_reg[`VTR_FLAG_LAST] && (s1_len_reg != mtu_bytes)) || s1_offset_misaligned ||
       (s1_reach > {1'b0, s1_msg_len_reg}) ||
       (s1_flags_reg[`VTR_FLAG_FIRST] != (s1_offset_reg == 32'd0)) ||
       (s1_flags_reg[`VTR_FLAG_LAST] != (s1_reach == {1'b0, s1_msg_len_reg})));

  // A SEND asks for its descriptor from S1 and goes on without the answer,
  // which it meets again at the head of the packet queue. A request is sent
  // only while its answer has a place in the answer queue.
  assign m_rdesc_valid = !rst && s1_valid_reg && s1_send && !s1_sent_reg && desc_credit;
  assign m_rdesc_conn = s1_conn_reg;
  assign m_rdesc_gen = s1_gen_reg;
  assign m_rdesc_seq = s1_msg_id_reg[`VTR_MSG_SEQ_W-1:0];
  assign s1_request = m_rdesc_valid && m_rdesc_ready;
  assign s1_requested = !s1_send || s1_sent_reg || s1_request;
  assign s1_advance = s1_valid_reg && s1_requested && packet_space;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_fresh_reg <= 1'b0;
    end else begin
      if (s1_take) begin
        s1_valid_reg <= pkt_fire;
      end
      s1_fresh_reg <= pkt_fire;
    end
    s1_conn_data_reg <= s1_conn_data;
    if (pkt_fire) begin
      s1_conn_reg           <= s_pkt_conn;
      s1_gen_reg            <= s_pkt_gen;
      s1_opcode_reg         <= s_pkt_opcode;
      s1_flags_reg          <= s_pkt_flags;
      s1_psn_reg            <= s_pkt_psn;
      s1_msg_id_reg         <= s_pkt_msg_id;
      s1_offset_reg         <= s_pkt_offset;
      s1_msg_len_reg        <= s_pkt_msg_len;
      s1_key_reg            <= s_pkt_key;
      s1_vaddr_reg          <= s_pkt_vaddr;
      s1_ecn_reg            <= s_pkt_ecn_ce;
      s1_len_reg            <= s_pkt_payload_len;
      s1_beat_reg           <= s_pkt_payload_beat;
      s1_byte_reg           <= s_pkt_payload_byte;
      s1_frame_beats_reg    <= s_pkt_frame_beats;
      s1_sink_key_reg       <= s_pkt_sink_key;
      s1_sink_vaddr_reg     <= s_pkt_sink_vaddr;
      s1_read_unmatched_reg <= s_pkt_read_unmatched;
      s1_sent_reg           <= 1'b0;
    end else if (s1_request) begin
      s1_sent_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // PACKET AND ANSWER QUEUES
  // ==========================================================================

  // Answers come back in request order, so the head SEND of the packet queue
  // always pairs with the head of the answer queue.
  wire               head_valid;
  wire [  PKT_W-1:0] head_data;
  wire               head_send;
  wire               head_fire;
  wire               answer_valid;
  wire [ DESC_W-1:0] answer_data;
  wire [COUNT_W-1:0] answer_count;
  reg  [COUNT_W-1:0] owed_reg;  // requests taken and not yet answered

  assign desc_credit = ({1'b0, owed_reg} + {1'b0, answer_count}) < DESC_DEPTH[COUNT_W:0];

  vtr_fifo #(
      .WIDTH  (PKT_W),
      .DEPTH  (DESC_DEPTH),
      .STORAGE("FLOP")
  ) u_packets (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s1_advance),
      .s_ready    (packet_space),
      .s_data     ({
        s1_conn_reg,
        s1_gen_reg,
        s1_opcode_reg,
        s1_flags_reg,
        s1_psn_reg,
        s1_msg_id_reg,
        s1_offset_reg,
        s1_msg_len_reg,
        s1_key_reg,
        s1_vaddr_reg,
        s1_ecn_reg,
        s1_len_reg,
        s1_beat_reg,
        s1_byte_reg,
        s1_frame_beats_reg,
        s1_sink_key_reg,
        s1_sink_vaddr_reg,
        s1_conn_data[`VTR_PLC_CONN_PD],
        s1_invalid
      }),
      .m_valid    (head_valid),
      .m_ready    (head_fire),
      .m_data     (head_data),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (DESC_W),
      .DEPTH  (DESC_DEPTH),
      .STORAGE("FLOP")
  ) u_answers (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_rdesc_valid),
      .s_ready    (s_rdesc_ready),
      .s_data     ({s_rdesc_hit, s_rdesc_addr, s_rdesc_key, s_rdesc_length}),
      .m_valid    (answer_valid),
      .m_ready    (head_fire && head_send),
      .m_data     (answer_data),
      .count      (answer_count),
      .almost_full()
  );

  always @(posedge clk) begin
    if (rst) begin
      owed_reg <= {COUNT_W{1'b0}};
    end else begin
      owed_reg <= owed_reg + {{(COUNT_W - 1) {1'b0}}, s1_request} -
          {{(COUNT_W - 1) {1'b0}}, (s_rdesc_valid && s_rdesc_ready)};
    end
  end

  // HEAD
  assign {m_conn, m_gen, m_opcode, m_flags, m_psn, m_msg_id, m_offset, m_msg_len, m_key, m_vaddr,
          m_ecn, m_len, m_beat, m_byte, m_frame_beats, m_sink_key, m_sink_vaddr, m_pd,
          m_invalid} = head_data;
  assign {m_desc_hit, m_desc_addr, m_desc_key, m_desc_length} = answer_data;
  assign head_send = (m_opcode == `VTR_OPC_SEND);
  assign m_valid = head_valid && (!head_send || answer_valid);
  assign head_fire = m_valid && m_ready;

endmodule
