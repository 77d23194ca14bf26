// Receive parser: ingress buffer, frame checks, connection lookup and packet classification.
`include "vtr_defs.vh"

module vtr_rx_parser #(
    parameter CONN_COUNT    = `VTR_CONN_MAX,                         // power of two, 64 or more
    parameter INGRESS_BEATS = `VTR_INGRESS_BYTES / `VTR_BEAT_BYTES,  // power of two
    parameter FRAME_SLOTS   = INGRESS_BEATS / 2,                     // frames held, power of two
    parameter MAX_BEATS     = 66,                                    // ingress frame limit
    parameter ADDR_W        = $clog2(INGRESS_BEATS)                  // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Receive stream from the MAC
    input  wire [`VTR_AXIS_DATA_W-1:0] s_axis_rx_tdata,
    input  wire [`VTR_AXIS_KEEP_W-1:0] s_axis_rx_tkeep,
    input  wire                        s_axis_rx_tlast,
    input  wire                        s_axis_rx_tuser,
    input  wire                        s_axis_rx_tvalid,
    output wire                        s_axis_rx_tready,

    // Global registers
    input wire         cfg_enable,
    input wire [ 47:0] cfg_local_mac,
    input wire [ 31:0] cfg_local_ip4,
    input wire [127:0] cfg_local_ip6,
    input wire [ 15:0] cfg_udp_port,

    // Hash table commands
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [                1:0] s_cmd_op,
    input  wire [`VTR_CONN_IDX_W-1:0] s_cmd_index,
    input  wire [     `VTR_GEN_W-1:0] s_cmd_gen,
    input  wire [`VTR_CONN_NUM_W-1:0] s_cmd_data,
    output wire                       m_cmd_done_valid,
    output wire [                1:0] m_cmd_status,

    // Configuration snapshots from the context store
    output wire                        m_ctx_req_valid,
    input  wire                        m_ctx_req_ready,
    output wire [  `VTR_CTX_OP_W-1:0]  m_ctx_req_op,
    output wire [ `VTR_CTX_REC_W-1:0]  m_ctx_req_rec,
    output wire [`VTR_CONN_IDX_W-1:0]  m_ctx_req_conn,
    output wire [     `VTR_GEN_W-1:0]  m_ctx_req_gen,
    input  wire                        s_ctx_rsp_valid,
    output wire                        s_ctx_rsp_ready,
    input  wire [     `VTR_CFG_W-1:0]  s_ctx_rsp_data,
    input  wire                        s_ctx_rsp_mismatch,

    // Look-ahead translation hint to placement
    output wire                        m_xlat_hint_valid,
    input  wire                        m_xlat_hint_ready,
    output wire [`VTR_CONN_IDX_W-1:0]  m_xlat_hint_conn,
    output wire [     `VTR_GEN_W-1:0]  m_xlat_hint_gen,
    output wire [     `VTR_KEY_W-1:0]  m_xlat_hint_key,
    output wire [    `VTR_ADDR_W-1:0]  m_xlat_hint_vaddr,
    output wire [               12:0]  m_xlat_hint_len,

    // Parsed data packets to placement
    output wire                        m_pkt_valid,
    input  wire                        m_pkt_ready,
    output wire [`VTR_CONN_IDX_W-1:0]  m_pkt_conn,
    output wire [     `VTR_GEN_W-1:0]  m_pkt_gen,
    output wire [     `VTR_OPC_W-1:0]  m_pkt_opcode,
    output wire [                7:0]  m_pkt_flags,
    output wire [     `VTR_PSN_W-1:0]  m_pkt_psn,
    output wire [  `VTR_MSG_ID_W-1:0]  m_pkt_msg_id,
    output wire [     `VTR_LEN_W-1:0]  m_pkt_offset,
    output wire [     `VTR_LEN_W-1:0]  m_pkt_msg_len,
    output wire [     `VTR_KEY_W-1:0]  m_pkt_key,
    output wire [    `VTR_ADDR_W-1:0]  m_pkt_vaddr,
    output wire                        m_pkt_ecn_ce,
    output wire [               12:0]  m_pkt_payload_len,
    output wire [         ADDR_W-1:0]  m_pkt_payload_beat,
    output wire [               5:0]   m_pkt_payload_byte,
    output wire [               6:0]   m_pkt_frame_beats,
    output wire [     `VTR_KEY_W-1:0]  m_pkt_sink_key,
    output wire [    `VTR_ADDR_W-1:0]  m_pkt_sink_vaddr,
    output wire                        m_pkt_read_unmatched,

    // ACK frames to the ACK engine
    output wire                        m_ack_in_valid,
    input  wire                        m_ack_in_ready,
    output wire [`VTR_CONN_IDX_W-1:0]  m_ack_in_conn,
    output wire [     `VTR_GEN_W-1:0]  m_ack_in_gen,
    output wire [     `VTR_PSN_W-1:0]  m_ack_in_psn,
    output wire [     `VTR_SYN_W-1:0]  m_ack_in_syndrome,
    output wire [                7:0]  m_ack_in_flags,
    output wire [     `VTR_PSN_W-1:0]  m_ack_in_nak_psn,
    output wire [     `VTR_PSN_W-1:0]  m_ack_in_sack_base,
    output wire [  `VTR_BITMAP_W-1:0]  m_ack_in_sack_map,

    // Ingress buffer read port and frees from placement
    input  wire                        ingress_rd_en,
    input  wire [         ADDR_W-1:0]  ingress_rd_addr,
    output wire [`VTR_AXIS_DATA_W-1:0] ingress_rd_data,
    input  wire                        s_ingress_free_valid,
    output wire                        s_ingress_free_ready,
    input  wire [                6:0]  s_ingress_free_beats,

    // Statistics pulses
    output wire                   m_drop_valid,
    output wire [`VTR_DROP_W-1:0] m_drop_cause,
    output wire                   m_rx_frame_valid,
    output wire [           16:0] m_rx_frame_bytes
);

  // SIZES
  localparam DATA_W = `VTR_AXIS_DATA_W;
  localparam IDX_W = `VTR_CONN_IDX_W;
  localparam GEN_W = `VTR_GEN_W;
  localparam DROP_W = `VTR_DROP_W;
  localparam AWAIT_DEPTH = 4;  // the context store's response credits
  localparam SLOT_COUNT_W = $clog2(FRAME_SLOTS + 1);
  localparam HELD_W = ADDR_W + 1;
  localparam [HELD_W-1:0] BUFFER_BEATS = INGRESS_BEATS[HELD_W-1:0];
  localparam [SLOT_COUNT_W-1:0] SLOT_LIMIT = FRAME_SLOTS[SLOT_COUNT_W-1:0];
  localparam integer PAYLOAD_OFS4 = `VTR_PAYLOAD_OFS4 % `VTR_BEAT_BYTES;
  localparam integer PAYLOAD_OFS6 = `VTR_PAYLOAD_OFS6 % `VTR_BEAT_BYTES;
  localparam [5:0] PAYLOAD_BYTE4 = PAYLOAD_OFS4[5:0];
  localparam [5:0] PAYLOAD_BYTE6 = PAYLOAD_OFS6[5:0];
  localparam [ADDR_W-1:0] PAYLOAD_BEAT = `VTR_PAYLOAD_OFS4 / `VTR_BEAT_BYTES;
  localparam [16:0] HINT_OVERHEAD = `VTR_UDP_HDR_BYTES + `VTR_TH_BYTES + `VTR_CRC_BYTES;
  localparam [16:0] HINT_MAX = 17'd4096;

  // Field record, one per frame, in frame order
  localparam FLD_W = 1 + 1 + 8 + 8 + 24 + 32 + 32 + 32 + 32 + 64 + 96 + 128 + ADDR_W;
  // Lookup record: header verdict, hash result, READ_RESPONSE
  localparam LKP_W = 1 + DROP_W + 1 + IDX_W + GEN_W + 1;
  // End record: frame end verdict
  localparam END_W = 1 + DROP_W + 1 + 13 + 7;
  // Await record: early verdict while the snapshot is outstanding
  localparam AWAIT_W = 1 + DROP_W + IDX_W + GEN_W + 1 + 13 + 7 + 1;
  localparam REL_W = 1 + 7;

  // INGRESS
  wire                        in_frame;
  wire                        discarding;
  wire                        beat_stored;
  wire                        frame_started;
  wire                        buf_we;
  wire [          ADDR_W-1:0] buf_waddr;
  wire [          DATA_W-1:0] buf_wdata;
  wire                        hdr_valid;
  wire                        hdr_lookup;
  wire [          ADDR_W-1:0] hdr_start;
  wire                        hdr_ipv6;
  wire                        hdr_ecn_ce;
  wire [ `VTR_CONN_NUM_W-1:0] hdr_number;
  wire [      `VTR_OPC_W-1:0] hdr_opcode;
  wire [                 7:0] hdr_flags;
  wire [      `VTR_PSN_W-1:0] hdr_psn;
  wire [   `VTR_MSG_ID_W-1:0] hdr_msg_id;
  wire [      `VTR_LEN_W-1:0] hdr_offset;
  wire [      `VTR_LEN_W-1:0] hdr_msg_len;
  wire [      `VTR_KEY_W-1:0] hdr_key;
  wire [     `VTR_ADDR_W-1:0] hdr_vaddr;
  wire [                95:0] hdr_aux;
  wire [               127:0] hdr_src_ip;
  wire [                15:0] hdr_udp_len;
  wire                        hchk_valid;
  wire                        hchk_drop;
  wire [          DROP_W-1:0] hchk_cause;
  wire                        end_valid;
  wire                        end_drop;
  wire [          DROP_W-1:0] end_cause;
  wire                        end_overflow;
  wire [                12:0] end_payload_len;
  wire [                 6:0] end_beats;
  wire                        rx_ready;

  assign s_axis_rx_tready = rx_ready;

  vtr_rx_ingress #(
      .INGRESS_BEATS(INGRESS_BEATS),
      .MAX_BEATS    (MAX_BEATS)
  ) u_ingress (
      .clk             (clk),
      .rst             (rst),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(rx_ready),
      .cfg_local_mac   (cfg_local_mac),
      .cfg_local_ip4   (cfg_local_ip4),
      .cfg_local_ip6   (cfg_local_ip6),
      .cfg_udp_port    (cfg_udp_port),
      .in_frame        (in_frame),
      .discarding      (discarding),
      .beat_stored     (beat_stored),
      .frame_started   (frame_started),
      .buf_we          (buf_we),
      .buf_waddr       (buf_waddr),
      .buf_wdata       (buf_wdata),
      .hdr_valid       (hdr_valid),
      .hdr_lookup      (hdr_lookup),
      .hdr_start       (hdr_start),
      .hdr_ipv6        (hdr_ipv6),
      .hdr_ecn_ce      (hdr_ecn_ce),
      .hdr_number      (hdr_number),
      .hdr_opcode      (hdr_opcode),
      .hdr_flags       (hdr_flags),
      .hdr_psn         (hdr_psn),
      .hdr_msg_id      (hdr_msg_id),
      .hdr_offset      (hdr_offset),
      .hdr_msg_len     (hdr_msg_len),
      .hdr_key         (hdr_key),
      .hdr_vaddr       (hdr_vaddr),
      .hdr_aux         (hdr_aux),
      .hdr_src_ip      (hdr_src_ip),
      .hdr_udp_len     (hdr_udp_len),
      .hchk_valid      (hchk_valid),
      .hchk_drop       (hchk_drop),
      .hchk_cause      (hchk_cause),
      .end_valid       (end_valid),
      .end_drop        (end_drop),
      .end_cause       (end_cause),
      .end_overflow    (end_overflow),
      .end_payload_len (end_payload_len),
      .end_beats       (end_beats),
      .stat_frame_valid(m_rx_frame_valid),
      .stat_frame_bytes(m_rx_frame_bytes)
  );

  // INGRESS BUFFER
  vtr_ram_1r1w #(
      .DEPTH(INGRESS_BEATS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk  (clk),
      .rst  (rst),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata),
      .re   (ingress_rd_en),
      .raddr(ingress_rd_addr),
      .rdata(ingress_rd_data)
  );

  // HASH LOOKUP
  wire             result_valid;
  wire             result_hit;
  wire [IDX_W-1:0] result_index;
  wire [GEN_W-1:0] result_gen;

  vtr_rx_hash #(
      .CONN_COUNT(CONN_COUNT)
  ) u_hash (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .s_lookup_valid  (hdr_valid && hdr_lookup),
      .s_lookup_number (hdr_number),
      .m_result_valid  (result_valid),
      .m_result_hit    (result_hit),
      .m_result_index  (result_index),
      .m_result_gen    (result_gen),
      .s_cmd_valid     (s_cmd_valid),
      .s_cmd_ready     (s_cmd_ready),
      .s_cmd_op        (s_cmd_op),
      .s_cmd_index     (s_cmd_index),
      .s_cmd_gen       (s_cmd_gen),
      .s_cmd_data      (s_cmd_data),
      .m_cmd_done_valid(m_cmd_done_valid),
      .m_cmd_status    (m_cmd_status)
  );

  // TRANSLATION HINT
  // The hint leaves with the hash result, three cycles after the header is
  // complete. A hint that finds the previous one still waiting is dropped.
  reg                     hint_a_valid_reg;
  reg  [  `VTR_KEY_W-1:0] hint_a_key_reg;
  reg  [            32:0] hint_a_low_reg;
  reg  [            31:0] hint_a_high_reg;
  reg  [            16:0] hint_a_len_reg;
  reg                     hint_b_valid_reg;
  reg  [  `VTR_KEY_W-1:0] hint_b_key_reg;
  reg  [ `VTR_ADDR_W-1:0] hint_b_vaddr_reg;
  reg  [            12:0] hint_b_len_reg;
  reg                     hint_valid_reg;
  reg  [       IDX_W-1:0] hint_conn_reg;
  reg  [       GEN_W-1:0] hint_gen_reg;
  reg  [  `VTR_KEY_W-1:0] hint_key_reg;
  reg  [ `VTR_ADDR_W-1:0] hint_vaddr_reg;
  reg  [            12:0] hint_len_reg;
  wire                    hint_fire;

  assign hint_fire = hint_b_valid_reg && result_hit && !hchk_drop &&
      (!hint_valid_reg || m_xlat_hint_ready);

  always @(posedge clk) begin
    if (rst) begin
      hint_a_valid_reg <= 1'b0;
      hint_b_valid_reg <= 1'b0;
      hint_valid_reg   <= 1'b0;
    end else begin
      hint_a_valid_reg <= hdr_valid && hdr_lookup &&
          ((hdr_opcode == `VTR_OPC_WRITE) || (hdr_opcode == `VTR_OPC_READ_RESP));
      hint_b_valid_reg <= hint_a_valid_reg && (hint_a_len_reg != 17'd0) &&
          !hint_a_len_reg[16] && (hint_a_len_reg <= HINT_MAX);
      if (hint_fire) begin
        hint_valid_reg <= 1'b1;
      end else if (m_xlat_hint_ready) begin
        hint_valid_reg <= 1'b0;
      end
    end
    hint_a_key_reg   <= hdr_key;
    hint_a_low_reg   <= {1'b0, hdr_vaddr[31:0]} + {1'b0, hdr_offset};
    hint_a_high_reg  <= hdr_vaddr[63:32];
    hint_a_len_reg   <= {1'b0, hdr_udp_len} - HINT_OVERHEAD;
    hint_b_key_reg   <= hint_a_key_reg;
    hint_b_vaddr_reg <= {hint_a_high_reg + {31'd0, hint_a_low_reg[32]}, hint_a_low_reg[31:0]};
    hint_b_len_reg   <= hint_a_len_reg[12:0];
    if (hint_fire) begin
      hint_conn_reg  <= result_index;
      hint_gen_reg   <= result_gen;
      hint_key_reg   <= hint_b_key_reg;
      hint_vaddr_reg <= hint_b_vaddr_reg;
      hint_len_reg   <= hint_b_len_reg;
    end
  end

  assign m_xlat_hint_valid = !rst && hint_valid_reg;
  assign m_xlat_hint_conn  = hint_conn_reg;
  assign m_xlat_hint_gen   = hint_gen_reg;
  assign m_xlat_hint_key   = hint_key_reg;
  assign m_xlat_hint_vaddr = hint_vaddr_reg;
  assign m_xlat_hint_len   = hint_len_reg;

  // REQUESTER RECORD MARK
  // A READ_RESPONSE or an ACK is checked against the requester record. The
  // lookup record is pushed two cycles after the header, so the opcode class
  // is carried along to it.
  reg read_resp_a_reg;
  reg read_resp_b_reg;

  always @(posedge clk) begin
    read_resp_a_reg <= (hdr_opcode == `VTR_OPC_READ_RESP) || (hdr_opcode == `VTR_OPC_ACK);
    read_resp_b_reg <= read_resp_a_reg;
  end

  // FRAME RECORDS
  // Every frame pushes one record into each FIFO, in frame order. A frame
  // holds a slot from its first beat until its buffer space is released,
  // and the slot limit gates the first beat, so no FIFO can overflow.
  wire               fld_s_ready;
  wire               fld_valid;
  wire               fld_pop;
  wire [  FLD_W-1:0] fld_data;
  wire               lkp_s_ready;
  wire               lkp_valid;
  wire               lkp_pop;
  wire [  LKP_W-1:0] lkp_data;
  wire               end_s_ready;
  wire               end_head_valid;
  wire [  END_W-1:0] end_data;

  vtr_fifo #(
      .WIDTH(FLD_W),
      .DEPTH(FRAME_SLOTS)
  ) u_field_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (hdr_valid),
      .s_ready    (fld_s_ready),
      .s_data     ({hdr_ipv6, hdr_ecn_ce, hdr_opcode, hdr_flags, hdr_psn, hdr_msg_id, hdr_offset,
                    hdr_msg_len, hdr_key, hdr_vaddr, hdr_aux, hdr_src_ip, hdr_start}),
      .m_valid    (fld_valid),
      .m_ready    (fld_pop),
      .m_data     (fld_data),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH(LKP_W),
      .DEPTH(FRAME_SLOTS)
  ) u_lookup_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (hchk_valid),
      .s_ready    (lkp_s_ready),
      .s_data     ({hchk_drop, hchk_cause, result_hit, result_index, result_gen, read_resp_b_reg}),
      .m_valid    (lkp_valid),
      .m_ready    (lkp_pop),
      .m_data     (lkp_data),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH(END_W),
      .DEPTH(FRAME_SLOTS)
  ) u_end_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (end_valid),
      .s_ready    (end_s_ready),
      .s_data     ({end_drop, end_cause, end_overflow, end_payload_len, end_beats}),
      .m_valid    (end_head_valid),
      .m_ready    (lkp_pop),
      .m_data     (end_data),
      .count      (),
      .almost_full()
  );

  // EARLY VERDICT
  // The lowest drop cause of the header and frame end checks, then a hash
  // miss. Only frames that pass both need a configuration snapshot.
  wire              lkp_drop;
  wire [DROP_W-1:0] lkp_cause;
  wire              lkp_hit;
  wire [ IDX_W-1:0] lkp_index;
  wire [ GEN_W-1:0] lkp_gen;
  wire              lkp_read_resp;
  wire              end_rec_drop;
  wire [DROP_W-1:0] end_rec_cause;
  wire              end_rec_overflow;
  wire [      12:0] end_rec_payload;
  wire [       6:0] end_rec_beats;
  reg               early_drop;
  reg  [DROP_W-1:0] early_cause;

  assign {lkp_drop, lkp_cause, lkp_hit, lkp_index, lkp_gen, lkp_read_resp} = lkp_data;
  assign {end_rec_drop, end_rec_cause, end_rec_overflow, end_rec_payload, end_rec_beats} = end_data;

  always @* begin
    early_drop  = 1'b1;
    early_cause = `VTR_DROP_UNKNOWN_CONN;
    if (lkp_drop && (!end_rec_drop || (lkp_cause < end_rec_cause))) begin
      early_cause = lkp_cause;
    end else if (end_rec_drop) begin
      early_cause = end_rec_cause;
    end else if (lkp_hit) begin
      early_drop = 1'b0;
    end
  end

  // SNAPSHOT REQUEST
  // A READ_RESPONSE also needs the requester record for its read sequence
  // check, and an ACK for its window check. That snapshot is requested
  // first, so it is answered first.
  reg                req_valid_reg;
  reg  [AWAIT_W-1:0] req_record_reg;
  reg                req_read_sent_reg;
  wire               req_need_snapshot;
  wire               req_need_read;
  wire               req_cfg_turn;
  wire               await_s_ready;
  wire               req_leave;
  wire               req_load;

  assign req_need_snapshot = !req_record_reg[AWAIT_W-1];
  assign req_need_read = req_record_reg[0];
  assign req_cfg_turn = !req_need_read || req_read_sent_reg;
  assign req_leave = req_valid_reg && await_s_ready &&
      (!req_need_snapshot || (m_ctx_req_ready && req_cfg_turn));
  assign req_load = lkp_valid && end_head_valid && (!req_valid_reg || req_leave);
  assign lkp_pop = req_load;

  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg <= 1'b0;
    end else if (req_load) begin
      req_valid_reg <= 1'b1;
    end else if (req_leave) begin
      req_valid_reg <= 1'b0;
    end
    if (req_load) begin
      req_record_reg <= {early_drop, early_cause, lkp_index, lkp_gen, end_rec_overflow,
                         end_rec_payload, end_rec_beats, !early_drop && lkp_read_resp};
      req_read_sent_reg <= 1'b0;
    end else if (m_ctx_req_valid && m_ctx_req_ready) begin
      req_read_sent_reg <= 1'b1;
    end
  end

  assign m_ctx_req_valid = !rst && req_valid_reg && req_need_snapshot && await_s_ready;
  assign m_ctx_req_op    = `VTR_CTX_OP_SNAPSHOT;
  assign m_ctx_req_rec   = req_cfg_turn ? `VTR_CTX_REC_CFG : `VTR_CTX_REC_REQ;
  assign m_ctx_req_conn  = req_record_reg[GEN_W+1+13+7+1+:IDX_W];
  assign m_ctx_req_gen   = req_record_reg[1+13+7+1+:GEN_W];

  // AWAIT QUEUE
  wire               await_valid;
  wire               await_pop;
  wire [AWAIT_W-1:0] await_data;

  vtr_fifo #(
      .WIDTH(AWAIT_W),
      .DEPTH(AWAIT_DEPTH)
  ) u_await_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (req_leave),
      .s_ready    (await_s_ready),
      .s_data     (req_record_reg),
      .m_valid    (await_valid),
      .m_ready    (await_pop),
      .m_data     (await_data),
      .count      (),
      .almost_full()
  );

  // FINAL VERDICT
  wire                  wait_drop;
  wire [    DROP_W-1:0] wait_cause;
  wire [     IDX_W-1:0] wait_index;
  wire [     GEN_W-1:0] wait_gen;
  wire                  wait_overflow;
  wire [          12:0] wait_payload;
  wire [           6:0] wait_beats;
  wire                  wait_read;
  wire                  f_ipv6;
  wire                  f_ecn_ce;
  wire [           7:0] f_opcode;
  wire [           7:0] f_flags;
  wire [          23:0] f_psn;
  wire [          31:0] f_msg_id;
  wire [          31:0] f_offset;
  wire [          31:0] f_msg_len;
  wire [          31:0] f_key;
  wire [          63:0] f_vaddr;
  wire [          95:0] f_aux;
  wire [         127:0] f_src_ip;
  wire [    ADDR_W-1:0] f_start;
  wire [`VTR_CS_W-1:0]  cfg_state;
  wire                  cfg_ipv6;
  wire [         127:0] cfg_remote_ip;
  reg                   final_drop;
  reg  [    DROP_W-1:0] final_cause;
  wire                  is_ack;
  reg                   ack_ahead_reg;   // ACK beyond the next PSN
  reg                   ack_behind_reg;  // ACK below una
  wire                  target_free;
  wire                  pkt_free;
  wire                  ack_free;
  wire                  decide;

  assign {wait_drop, wait_cause, wait_index, wait_gen, wait_overflow, wait_payload, wait_beats,
          wait_read} = await_data;
  assign {f_ipv6, f_ecn_ce, f_opcode, f_flags, f_psn, f_msg_id, f_offset, f_msg_len, f_key,
          f_vaddr, f_aux, f_src_ip, f_start} = fld_data;
  assign cfg_state     = s_ctx_rsp_data[`VTR_CFG_STATE];
  assign cfg_ipv6      = s_ctx_rsp_data[`VTR_CFG_IPV6];
  assign cfg_remote_ip = s_ctx_rsp_data[`VTR_CFG_REMOTE_IP];

  // A stale generation means the record read belongs to a later connection,
  // so the source check is skipped and the frame counts as not ready.
  always @* begin
    final_drop  = 1'b1;
    final_cause = wait_cause;
    if (!wait_drop) begin
      if (s_ctx_rsp_mismatch) begin
        final_cause = `VTR_DROP_NOT_READY;
      end else if ((cfg_ipv6 != f_ipv6) ||
                   (f_ipv6 ? (cfg_remote_ip != f_src_ip) :
                             (cfg_remote_ip[31:0] != f_src_ip[31:0]))) begin
        final_cause = `VTR_DROP_SRC_MISMATCH;
      end else if ((cfg_state != `VTR_CS_READY) || !cfg_enable) begin
        final_cause = `VTR_DROP_NOT_READY;
      end else if (is_ack && ack_ahead_reg) begin
        final_cause = `VTR_DROP_WINDOW;
      end else if (is_ack && ack_behind_reg) begin
        final_cause = `VTR_DROP_DUPLICATE;
      end else if (wait_overflow) begin
        final_cause = `VTR_DROP_OVERFLOW;
      end else begin
        final_drop = 1'b0;
      end
    end
  end

  // REQUESTER RECORD CHECKS
  // The requester record answers first. A read sequence is outstanding when
  // it lies in [reads completed, next read sequence), modulo 2^16. An ACK
  // passes when its cumulative PSN lies in [una, next PSN]. Otherwise the
  // sign of its distance from una tells a late ACK from one ahead.
  reg                   read_got_reg;
  reg                   read_unmatched_reg;
  wire                  read_take;
  wire [          15:0] read_done;
  wire [          15:0] read_next;
  wire [          15:0] read_age;
  wire [          15:0] read_span;
  wire [`VTR_PSN_W-1:0] ack_una;
  wire [`VTR_PSN_W-1:0] ack_age;
  wire [`VTR_PSN_W-1:0] ack_span;
  wire                  ack_outside;

  assign read_done   = s_ctx_rsp_data[`VTR_REQ_READ_DONE];
  assign read_next   = s_ctx_rsp_data[`VTR_REQ_READ_SEQ];
  assign read_age    = f_msg_id[15:0] - read_done;
  assign read_span   = read_next - read_done;
  assign ack_una     = s_ctx_rsp_data[`VTR_REQ_UNA_PSN];
  assign ack_age     = f_psn - ack_una;
  assign ack_span    = s_ctx_rsp_data[`VTR_REQ_NEXT_PSN] - ack_una;
  assign ack_outside = ack_age > ack_span;
  assign read_take = !rst && await_valid && fld_valid && wait_read && !read_got_reg &&
      s_ctx_rsp_valid;

  always @(posedge clk) begin
    if (rst) begin
      read_got_reg <= 1'b0;
    end else if (read_take) begin
      read_got_reg <= 1'b1;
    end else if (decide) begin
      read_got_reg <= 1'b0;
    end
    if (read_take) begin
      read_unmatched_reg <= (f_msg_id[31:16] != 16'd0) || (read_age >= read_span);
      ack_ahead_reg      <= ack_outside && !ack_age[`VTR_PSN_W-1];
      ack_behind_reg     <= ack_outside && ack_age[`VTR_PSN_W-1];
    end
  end

  assign is_ack = (f_opcode == `VTR_OPC_ACK);
  assign target_free = final_drop || (is_ack ? ack_free : pkt_free);
  assign decide = !rst && await_valid && fld_valid &&
      (wait_drop || (s_ctx_rsp_valid && (!wait_read || read_got_reg))) && target_free;
  assign await_pop = decide;
  assign fld_pop = decide;
  assign s_ctx_rsp_ready = (decide && !wait_drop) || read_take;

  // OUTPUT REGISTERS
  // Valid outputs are also gated by rst, so nothing is offered in the first
  // reset cycle either.
  reg                     pkt_valid_reg;
  reg  [       IDX_W-1:0] pkt_conn_reg;
  reg  [       GEN_W-1:0] pkt_gen_reg;
  reg  [             7:0] pkt_opcode_reg;
  reg  [             7:0] pkt_flags_reg;
  reg  [            23:0] pkt_psn_reg;
  reg  [            31:0] pkt_msg_id_reg;
  reg  [            31:0] pkt_offset_reg;
  reg  [            31:0] pkt_msg_len_reg;
  reg  [            31:0] pkt_key_reg;
  reg  [            63:0] pkt_vaddr_reg;
  reg                     pkt_ecn_ce_reg;
  reg  [            12:0] pkt_payload_len_reg;
  reg  [      ADDR_W-1:0] pkt_payload_beat_reg;
  reg  [             5:0] pkt_payload_byte_reg;
  reg  [             6:0] pkt_frame_beats_reg;
  reg  [            95:0] pkt_sink_reg;
  reg                     pkt_read_unmatched_reg;
  reg                     ack_valid_reg;
  reg  [       IDX_W-1:0] ack_conn_reg;
  reg  [       GEN_W-1:0] ack_gen_reg;
  reg  [            23:0] ack_psn_reg;
  reg  [             7:0] ack_flags_reg;
  reg  [            23:0] ack_nak_psn_reg;
  reg  [            95:0] ack_sack_reg;
  reg                     drop_valid_reg;
  reg  [      DROP_W-1:0] drop_cause_reg;
  wire                    pkt_load;
  wire                    ack_load;

  assign pkt_free = !pkt_valid_reg || m_pkt_ready;
  assign ack_free = !ack_valid_reg || m_ack_in_ready;
  assign pkt_load = decide && !final_drop && !is_ack;
  assign ack_load = decide && !final_drop && is_ack;

  always @(posedge clk) begin
    if (rst) begin
      pkt_valid_reg  <= 1'b0;
      ack_valid_reg  <= 1'b0;
      drop_valid_reg <= 1'b0;
    end else begin
      if (pkt_load) begin
        pkt_valid_reg <= 1'b1;
      end else if (m_pkt_ready) begin
        pkt_valid_reg <= 1'b0;
      end
      if (ack_load) begin
        ack_valid_reg <= 1'b1;
      end else if (m_ack_in_ready) begin
        ack_valid_reg <= 1'b0;
      end
      drop_valid_reg <= decide && final_drop;
    end
    drop_cause_reg <= final_cause;
    if (pkt_load) begin
      pkt_conn_reg         <= wait_index;
      pkt_gen_reg          <= wait_gen;
      pkt_opcode_reg       <= f_opcode;
      pkt_flags_reg        <= f_flags;
      pkt_psn_reg          <= f_psn;
      pkt_msg_id_reg       <= f_msg_id;
      pkt_offset_reg       <= f_offset;
      pkt_msg_len_reg      <= f_msg_len;
      pkt_key_reg          <= f_key;
      pkt_vaddr_reg        <= f_vaddr;
      pkt_ecn_ce_reg       <= f_ecn_ce;
      pkt_payload_len_reg  <= wait_payload;
      pkt_payload_beat_reg <= f_start + PAYLOAD_BEAT;
      pkt_payload_byte_reg <= f_ipv6 ? PAYLOAD_BYTE6 : PAYLOAD_BYTE4;
      pkt_frame_beats_reg  <= wait_beats;
      pkt_sink_reg         <= f_aux;
      pkt_read_unmatched_reg <= wait_read && read_unmatched_reg;
    end
    if (ack_load) begin
      ack_conn_reg    <= wait_index;
      ack_gen_reg     <= wait_gen;
      ack_psn_reg     <= f_psn;
      ack_flags_reg   <= f_flags;
      ack_nak_psn_reg <= f_msg_id[23:0];
      ack_sack_reg    <= f_aux;
    end
  end

  assign m_pkt_valid        = !rst && pkt_valid_reg;
  assign m_pkt_conn         = pkt_conn_reg;
  assign m_pkt_gen          = pkt_gen_reg;
  assign m_pkt_opcode       = pkt_opcode_reg;
  assign m_pkt_flags        = pkt_flags_reg;
  assign m_pkt_psn          = pkt_psn_reg;
  assign m_pkt_msg_id       = pkt_msg_id_reg;
  assign m_pkt_offset       = pkt_offset_reg;
  assign m_pkt_msg_len      = pkt_msg_len_reg;
  assign m_pkt_key          = pkt_key_reg;
  assign m_pkt_vaddr        = pkt_vaddr_reg;
  assign m_pkt_ecn_ce       = pkt_ecn_ce_reg;
  assign m_pkt_payload_len  = pkt_payload_len_reg;
  assign m_pkt_payload_beat = pkt_payload_beat_reg;
  assign m_pkt_payload_byte = pkt_payload_byte_reg;
  assign m_pkt_frame_beats  = pkt_frame_beats_reg;
  assign m_pkt_sink_key     = pkt_sink_reg[95:64];
  assign m_pkt_sink_vaddr   = pkt_sink_reg[63:0];
  assign m_pkt_read_unmatched = pkt_read_unmatched_reg;

  assign m_ack_in_valid     = !rst && ack_valid_reg;
  assign m_ack_in_conn      = ack_conn_reg;
  assign m_ack_in_gen       = ack_gen_reg;
  assign m_ack_in_psn       = ack_psn_reg;
  assign m_ack_in_syndrome  = ack_sack_reg[95:88];
  assign m_ack_in_flags     = ack_flags_reg;
  assign m_ack_in_nak_psn   = ack_nak_psn_reg;
  assign m_ack_in_sack_base = ack_sack_reg[87:64];
  assign m_ack_in_sack_map  = ack_sack_reg[63:0];

  assign m_drop_valid = !rst && drop_valid_reg;
  assign m_drop_cause = drop_cause_reg;

  // RELEASE
  // Buffer space is returned in frame order. A frame handed to placement
  // waits for its free, and every other frame is returned when it reaches
  // the head.
  wire                    rel_s_ready;
  wire                    rel_valid;
  wire                    rel_pop;
  wire [       REL_W-1:0] rel_data;
  wire                    rel_kept;
  wire [             6:0] rel_beats;
  reg  [SLOT_COUNT_W-1:0] free_pending_reg;
  reg  [      HELD_W-1:0] beats_held_reg;
  reg  [SLOT_COUNT_W-1:0] frames_held_reg;

  assign {rel_kept, rel_beats} = rel_data;
  assign rel_pop = rel_valid &&
      (!rel_kept || (free_pending_reg != {SLOT_COUNT_W{1'b0}}) || s_ingress_free_valid);
  assign s_ingress_free_ready = 1'b1;

  vtr_fifo #(
      .WIDTH(REL_W),
      .DEPTH(FRAME_SLOTS)
  ) u_release_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (decide),
      .s_ready    (rel_s_ready),
      .s_data     ({pkt_load, wait_beats}),
      .m_valid    (rel_valid),
      .m_ready    (rel_pop),
      .m_data     (rel_data),
      .count      (),
      .almost_full()
  );

  always @(posedge clk) begin
    if (rst) begin
      free_pending_reg <= {SLOT_COUNT_W{1'b0}};
      beats_held_reg   <= {HELD_W{1'b0}};
      frames_held_reg  <= {SLOT_COUNT_W{1'b0}};
    end else begin
      free_pending_reg <= free_pending_reg + {{(SLOT_COUNT_W - 1) {1'b0}}, s_ingress_free_valid} -
          {{(SLOT_COUNT_W - 1) {1'b0}}, rel_pop && rel_kept};
      beats_held_reg <= beats_held_reg + {{(HELD_W - 1) {1'b0}}, beat_stored} -
          (rel_pop ? {{(HELD_W - 7) {1'b0}}, rel_beats} : {HELD_W{1'b0}});
      frames_held_reg <= frames_held_reg + {{(SLOT_COUNT_W - 1) {1'b0}}, frame_started} -
          {{(SLOT_COUNT_W - 1) {1'b0}}, rel_pop};
    end
  end

  // STREAM READY
  // Beats past the frame limit are taken and discarded without room. A
  // first beat also needs a free frame slot.
  assign rx_ready = !rst && init_done && (discarding ||
      ((beats_held_reg < BUFFER_BEATS) && (in_frame || (frames_held_reg < SLOT_LIMIT))));

endmodule
