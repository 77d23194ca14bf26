// Receive admission of placement from the region checks through the translation queue.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_admit #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter ADDR_W = 9,  // ingress beat address
    parameter XLAT_DEPTH = 4,  // packets waiting for translation, power of two
    parameter CONN_W = $clog2(CONN_COUNT),  // derived
    parameter JOB_W = 1 + 13 + 6 + 58 + 58 + 7 + 7 + ADDR_W + 6 + 7 + 7,
    parameter FENCE_W = CONN_W + `VTR_GEN_W + 24 + 8 + 8 + 32 + 32 + 1 + 10 + 24 + 64 + 1 + 2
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
    input  wire                     s_pkt_read_unmatched, // READ_RESPONSE of no outstanding read

    // GAP TRACKER
    output wire                      m_lookup_valid,
    input  wire                      m_lookup_ready,
    output wire [        CONN_W-1:0] m_lookup_conn,
    output wire [    `VTR_PSN_W-1:0] m_lookup_psn,
    output wire [    `VTR_GEN_W-1:0] m_lookup_gen,
    input  wire                      s_verdict_valid,
    output wire                      s_verdict_ready,
    input  wire [`VTR_VERDICT_W-1:0] s_verdict_code,
    input  wire [    `VTR_PSN_W-1:0] s_verdict_expected,
    input  wire [ `VTR_BITMAP_W-1:0] s_verdict_bitmap,
    input  wire                      s_verdict_gap_opened,
    input  wire                      s_verdict_gap_closed,
    input  wire                      s_verdict_stale,       // lookup of another generation
    input  wire                      s_verdict_barred,      // above the connection's refused PSN
    output wire                      m_decide_valid,
    input  wire                      m_decide_ready,
    output wire                      m_decide_commit,
    output wire                      m_decide_mark,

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

    // RESPONDER SLOT
    output wire                     m_rslot_valid,
    input  wire                     m_rslot_ready,
    output wire [       CONN_W-1:0] m_rslot_conn,
    output wire [   `VTR_GEN_W-1:0] m_rslot_gen,
    output wire                     m_rslot_expected,
    output wire [   `VTR_PSN_W-1:0] m_rslot_psn,
    output wire [`VTR_MSG_ID_W-1:0] m_rslot_msg_id,
    output wire [   `VTR_KEY_W-1:0] m_rslot_key,
    output wire [  `VTR_ADDR_W-1:0] m_rslot_vaddr,
    output wire [   `VTR_LEN_W-1:0] m_rslot_len,
    output wire [   `VTR_KEY_W-1:0] m_rslot_sink_key,
    output wire [  `VTR_ADDR_W-1:0] m_rslot_sink_vaddr,
    input  wire                     s_rslot_valid,
    output wire                     s_rslot_ready,
    input  wire                     s_rslot_granted,
    input  wire [              9:0] s_rslot_slot,

    // TABLES
    output wire                       conn_re,
    output wire [         CONN_W-1:0] conn_addr,
    input  wire [`VTR_PLC_CONN_W-1:0] conn_data,
    output wire                       region_re,
    output wire [  `VTR_REGION_W-1:0] region_addr,
    input  wire [ `VTR_PLC_REG_W-1:0] region_data,

    // TRANSLATION CACHE CLIENT
    output wire                        m_look_valid,
    input  wire                        m_look_ready,
    output wire [   `VTR_REGION_W-1:0] m_look_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_look_vpn,
    input  wire                        s_hit_valid,
    input  wire                        s_hit,
    input  wire [`VTR_PLC_FRAME_W-1:0] s_hit_frame,

    // WALKER CLIENT
    output wire                        m_walk_valid,
    input  wire                        m_walk_ready,
    output wire [   `VTR_REGION_W-1:0] m_walk_region,
    output wire [  `VTR_PLC_VPN_W-1:0] m_walk_vpn,
    output wire [     `VTR_PAGE_W-1:0] m_walk_page,
    output wire [                63:0] m_walk_base,
    output wire [                57:0] m_walk_table,
    input  wire                        s_done_valid,
    input  wire [   `VTR_REGION_W-1:0] s_done_region,
    input  wire [  `VTR_PLC_VPN_W-1:0] s_done_vpn,
    input  wire                        s_done_ok,
    input  wire                        s_done_error,
    input  wire [`VTR_PLC_FRAME_W-1:0] s_done_frame,

    // REFUSALS AND DROPS
    output wire                   m_nak_valid,
    input  wire                   m_nak_ready,
    output wire [     CONN_W-1:0] m_nak_conn,
    output wire [ `VTR_GEN_W-1:0] m_nak_gen,
    output wire [ `VTR_PSN_W-1:0] m_nak_psn,
    output wire [ `VTR_SYN_W-1:0] m_nak_syndrome,
    output wire                   m_dup_valid,
    input  wire                   m_dup_ready,
    output wire [     CONN_W-1:0] m_dup_conn,
    output wire [ `VTR_GEN_W-1:0] m_dup_gen,
    output wire                   m_drop_valid,
    output wire [`VTR_DROP_W-1:0] m_drop_cause,

    // ACK ENGINE PENDING ENTRIES
    input  wire pend_free,
    output wire pend_reserve,

    // WRITE JOBS AND FENCE ENTRIES
    output wire               m_job_valid,
    input  wire               m_job_ready,
    output wire [  JOB_W-1:0] m_job_data,
    output wire               m_fence_valid,
    input  wire               m_fence_ready,
    output wire [FENCE_W-1:0] m_fence_data,

    // PAGE AFTER EACH WRITTEN ACCESS
    output wire                   m_ahead_valid,
    output wire [ `VTR_KEY_W-1:0] m_ahead_key,
    output wire [`VTR_ADDR_W-1:0] m_ahead_vaddr,

    // DEREGISTER
    input  wire                     dereg_active,
    input  wire [`VTR_REGION_W-1:0] dereg_region,
    output wire                     admit_busy
);

  // PAGE HELPERS
  function [`VTR_PLC_VPN_W-1:0] vpn_of(input [63:0] address, input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: vpn_of = {4'd0, address[63:16]};
      `VTR_PAGE_2M:  vpn_of = {9'd0, address[63:21]};
      default:       vpn_of = address[63:12];
    endcase
  endfunction

  function [63:0] mask_of(input [`VTR_PAGE_W-1:0] page);
    case (page)
      `VTR_PAGE_64K: mask_of = 64'h0000_0000_0000_FFFF;
      `VTR_PAGE_2M:  mask_of = 64'h0000_0000_001F_FFFF;
      default:       mask_of = 64'h0000_0000_0000_0FFF;
    endcase
  endfunction

  // ==========================================================================
  // S1: HEADER CHECKS AND RECEIVE DESCRIPTORS
  // ==========================================================================

  wire                     front_valid;
  wire                     front_ready;
  wire [       CONN_W-1:0] front_conn;
  wire [   `VTR_GEN_W-1:0] front_gen;
  wire [   `VTR_OPC_W-1:0] front_opcode;
  wire [              7:0] front_flags;
  wire [   `VTR_PSN_W-1:0] front_psn;
  wire [`VTR_MSG_ID_W-1:0] front_msg_id;
  wire [   `VTR_LEN_W-1:0] front_offset;
  wire [   `VTR_LEN_W-1:0] front_msg_len;
  wire [   `VTR_KEY_W-1:0] front_key;
  wire [  `VTR_ADDR_W-1:0] front_vaddr;
  wire                     front_ecn;
  wire [             12:0] front_len;
  wire [       ADDR_W-1:0] front_beat;
  wire [              5:0] front_byte;
  wire [              6:0] front_frame_beats;
  wire [   `VTR_KEY_W-1:0] front_sink_key;
  wire [  `VTR_ADDR_W-1:0] front_sink_vaddr;
  wire [    `VTR_PD_W-1:0] front_pd;
  wire                     front_invalid;
  wire                     front_desc_hit;
  wire [  `VTR_ADDR_W-1:0] front_desc_addr;
  wire [   `VTR_KEY_W-1:0] front_desc_key;
  wire [   `VTR_LEN_W-1:0] front_desc_length;

  vtr_plc_admit_front #(
      .CONN_COUNT(CONN_COUNT),
      .ADDR_W    (ADDR_W)
  ) front (
      .clk                 (clk),
      .rst                 (rst),
      .enable              (enable),
      .s_pkt_valid         (s_pkt_valid),
      .s_pkt_ready         (s_pkt_ready),
      .s_pkt_conn          (s_pkt_conn),
      .s_pkt_gen           (s_pkt_gen),
      .s_pkt_opcode        (s_pkt_opcode),
      .s_pkt_flags         (s_pkt_flags),
      .s_pkt_psn           (s_pkt_psn),
      .s_pkt_msg_id        (s_pkt_msg_id),
      .s_pkt_offset        (s_pkt_offset),
      .s_pkt_msg_len       (s_pkt_msg_len),
      .s_pkt_key           (s_pkt_key),
      .s_pkt_vaddr         (s_pkt_vaddr),
      .s_pkt_ecn_ce        (s_pkt_ecn_ce),
      .s_pkt_payload_len   (s_pkt_payload_len),
      .s_pkt_payload_beat  (s_pkt_payload_beat),
      .s_pkt_payload_byte  (s_pkt_payload_byte),
      .s_pkt_frame_beats   (s_pkt_frame_beats),
      .s_pkt_sink_key      (s_pkt_sink_key),
      .s_pkt_sink_vaddr    (s_pkt_sink_vaddr),
      .s_pkt_read_unmatched(s_pkt_read_unmatched),
      .conn_re             (conn_re),
      .conn_addr           (conn_addr),
      .conn_data           (conn_data),
      .m_rdesc_valid       (m_rdesc_valid),
      .m_rdesc_ready       (m_rdesc_ready),
      .m_rdesc_conn        (m_rdesc_conn),
      .m_rdesc_gen         (m_rdesc_gen),
      .m_rdesc_seq         (m_rdesc_seq),
      .s_rdesc_valid       (s_rdesc_valid),
      .s_rdesc_ready       (s_rdesc_ready),
      .s_rdesc_hit         (s_rdesc_hit),
      .s_rdesc_addr        (s_rdesc_addr),
      .s_rdesc_key         (s_rdesc_key),
      .s_rdesc_length      (s_rdesc_length),
      .m_valid             (front_valid),
      .m_ready             (front_ready),
      .m_conn              (front_conn),
      .m_gen               (front_gen),
      .m_opcode            (front_opcode),
      .m_flags             (front_flags),
      .m_psn               (front_psn),
      .m_msg_id            (front_msg_id),
      .m_offset            (front_offset),
      .m_msg_len           (front_msg_len),
      .m_key               (front_key),
      .m_vaddr             (front_vaddr),
      .m_ecn               (front_ecn),
      .m_len               (front_len),
      .m_beat              (front_beat),
      .m_byte              (front_byte),
      .m_frame_beats       (front_frame_beats),
      .m_sink_key          (front_sink_key),
      .m_sink_vaddr        (front_sink_vaddr),
      .m_pd                (front_pd),
      .m_invalid           (front_invalid),
      .m_desc_hit          (front_desc_hit),
      .m_desc_addr         (front_desc_addr),
      .m_desc_key          (front_desc_key),
      .m_desc_length       (front_desc_length)
  );

  // ==========================================================================
  // S2: REGION ENTRY AND GAP LOOKUP
  // ==========================================================================

  reg                       s2_valid_reg;
  reg                       s2_fresh_reg;
  reg  [        CONN_W-1:0] s2_conn_reg;
  reg  [    `VTR_GEN_W-1:0] s2_gen_reg;
  reg  [    `VTR_OPC_W-1:0] s2_opcode_reg;
  reg  [               7:0] s2_flags_reg;
  reg  [    `VTR_PSN_W-1:0] s2_psn_reg;
  reg  [ `VTR_MSG_ID_W-1:0] s2_msg_id_reg;
  reg  [    `VTR_LEN_W-1:0] s2_msg_len_reg;
  reg  [    `VTR_KEY_W-1:0] s2_key_reg;
  reg  [   `VTR_ADDR_W-1:0] s2_vaddr_reg;
  reg                       s2_ecn_reg;
  reg  [              12:0] s2_len_reg;
  reg  [        ADDR_W-1:0] s2_beat_reg;
  reg  [               5:0] s2_byte_reg;
  reg  [               6:0] s2_frame_beats_reg;
  reg  [    `VTR_KEY_W-1:0] s2_sink_key_reg;
  reg  [   `VTR_ADDR_W-1:0] s2_sink_vaddr_reg;
  reg  [     `VTR_PD_W-1:0] s2_pd_reg;
  reg  [    `VTR_KEY_W-1:0] s2_check_key_reg;  // key the access is checked against
  reg  [   `VTR_ADDR_W-1:0] s2_start_reg;
  reg  [    `VTR_LEN_W-1:0] s2_access_len_reg;
  reg  [    `VTR_ACC_W-1:0] s2_right_reg;  // one-hot right needed
  reg                       s2_invalid_reg;
  reg                       s2_rnr_reg;
  reg                       s2_too_long_reg;
  reg  [`VTR_PLC_REG_W-1:0] s2_region_data_reg;

  wire                      s2_take;
  wire                      s2_advance;
  wire                      s3_take;
  wire                      front_fire;
  wire                      front_send;
  wire                      front_read_req;
  wire [`VTR_PLC_REG_W-1:0] s2_region;
  wire [    `VTR_KEY_W-1:0] front_check_key;
  wire [    `VTR_ACC_W-1:0] front_right;

  // The gap lookup leaves as the packet enters S3, late enough that the
  // verdict, not the packet, is what the decision waits for. The gap tracker
  // holds two lookups, and a lookup at S1 let the descriptor and region
  // checks of those two packets set the rate.
  assign m_lookup_valid = !rst && s2_valid_reg && s3_take;
  assign m_lookup_conn = s2_conn_reg;
  assign m_lookup_psn = s2_psn_reg;
  assign m_lookup_gen = s2_gen_reg;

  assign s2_take = !s2_valid_reg || s2_advance;
  assign s2_advance = s2_valid_reg && s3_take && m_lookup_ready;
  assign front_ready = s2_take;
  assign front_fire = front_valid && front_ready;
  assign front_send = (front_opcode == `VTR_OPC_SEND);
  assign front_read_req = (front_opcode == `VTR_OPC_READ_REQ);
  assign front_check_key = front_send ? front_desc_key : front_key;
  assign front_right = (front_opcode == `VTR_OPC_WRITE) ? (4'd1 << `VTR_ACC_REMOTE_WRITE) :
      (front_read_req ? (4'd1 << `VTR_ACC_REMOTE_READ) : (4'd1 << `VTR_ACC_LOCAL_WRITE));
  assign region_re = front_fire;
  assign region_addr = front_check_key[`VTR_KEY_INDEX];
  assign s2_region = s2_fresh_reg ? region_data : s2_region_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s2_fresh_reg <= 1'b0;
    end else begin
      if (s2_take) begin
        s2_valid_reg <= front_fire;
      end
      s2_fresh_reg <= front_fire;
    end
    s2_region_data_reg <= s2_region;
    if (front_fire) begin
      s2_conn_reg <= front_conn;
      s2_gen_reg <= front_gen;
      s2_opcode_reg <= front_opcode;
      s2_flags_reg <= front_flags;
      s2_psn_reg <= front_psn;
      s2_msg_id_reg <= front_msg_id;
      s2_msg_len_reg <= front_msg_len;
      s2_key_reg <= front_key;
      s2_vaddr_reg <= front_vaddr;
      s2_ecn_reg <= front_ecn;
      s2_len_reg <= front_len;
      s2_beat_reg <= front_beat;
      s2_byte_reg <= front_byte;
      s2_frame_beats_reg <= front_frame_beats;
      s2_sink_key_reg <= front_sink_key;
      s2_sink_vaddr_reg <= front_sink_vaddr;
      s2_pd_reg <= front_pd;
      s2_check_key_reg <= front_check_key;
      s2_start_reg <= (front_send ? front_desc_addr : front_vaddr) +
          (front_read_req ? 64'd0 : {32'd0, front_offset});
      s2_access_len_reg <= front_read_req ? front_msg_len : {19'd0, front_len};
      s2_right_reg <= front_right;
      s2_invalid_reg <= front_invalid;
      s2_rnr_reg <= front_send && !front_desc_hit;
      s2_too_long_reg <= front_send && (front_msg_len > front_desc_length);
    end
  end

  // ==========================================================================
  // S3: KEY, DOMAIN AND RIGHTS
  // ==========================================================================

  reg                       s3_valid_reg;
  reg  [        CONN_W-1:0] s3_conn_reg;
  reg  [    `VTR_GEN_W-1:0] s3_gen_reg;
  reg  [    `VTR_OPC_W-1:0] s3_opcode_reg;
  reg  [               7:0] s3_flags_reg;
  reg  [    `VTR_PSN_W-1:0] s3_psn_reg;
  reg  [ `VTR_MSG_ID_W-1:0] s3_msg_id_reg;
  reg  [    `VTR_LEN_W-1:0] s3_msg_len_reg;
  reg  [    `VTR_KEY_W-1:0] s3_key_reg;
  reg  [   `VTR_ADDR_W-1:0] s3_vaddr_reg;
  reg                       s3_ecn_reg;
  reg  [              12:0] s3_len_reg;
  reg  [        ADDR_W-1:0] s3_beat_reg;
  reg  [               5:0] s3_byte_reg;
  reg  [               6:0] s3_frame_beats_reg;
  reg  [    `VTR_KEY_W-1:0] s3_sink_key_reg;
  reg  [   `VTR_ADDR_W-1:0] s3_sink_vaddr_reg;
  reg  [ `VTR_REGION_W-1:0] s3_region_reg;
  reg  [    `VTR_KEY_W-1:0] s3_check_key_reg;
  reg  [   `VTR_ADDR_W-1:0] s3_start_reg;
  reg  [     `VTR_ADDR_W:0] s3_end_reg;
  reg                       s3_empty_reg;  // zero bytes, not checked
  reg                       s3_invalid_reg;
  reg                       s3_rnr_reg;
  reg                       s3_access_reg;
  reg  [`VTR_PLC_REG_W-1:0] s3_entry_reg;

  wire                      s3_advance;
  wire                      s2_entry_fault;

  assign s3_take = !s3_valid_reg || s3_advance;
  assign s2_entry_fault = !s2_region[`VTR_PLC_REG_VALID] ||
      (s2_region[`VTR_PLC_REG_KEY] != s2_check_key_reg) ||
      (s2_region[`VTR_PLC_REG_PD] != s2_pd_reg) ||
      ((s2_region[`VTR_PLC_REG_RIGHTS] & s2_right_reg) == 4'd0);

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else if (s3_take) begin
      s3_valid_reg <= s2_advance;
    end
    if (s2_advance) begin
      s3_conn_reg        <= s2_conn_reg;
      s3_gen_reg         <= s2_gen_reg;
      s3_opcode_reg      <= s2_opcode_reg;
      s3_flags_reg       <= s2_flags_reg;
      s3_psn_reg         <= s2_psn_reg;
      s3_msg_id_reg      <= s2_msg_id_reg;
      s3_msg_len_reg     <= s2_msg_len_reg;
      s3_key_reg         <= s2_key_reg;
      s3_vaddr_reg       <= s2_vaddr_reg;
      s3_ecn_reg         <= s2_ecn_reg;
      s3_len_reg         <= s2_len_reg;
      s3_beat_reg        <= s2_beat_reg;
      s3_byte_reg        <= s2_byte_reg;
      s3_frame_beats_reg <= s2_frame_beats_reg;
      s3_sink_key_reg    <= s2_sink_key_reg;
      s3_sink_vaddr_reg  <= s2_sink_vaddr_reg;
      s3_region_reg      <= s2_check_key_reg[`VTR_KEY_INDEX];
      s3_check_key_reg   <= s2_check_key_reg;
      s3_start_reg       <= s2_start_reg;
      s3_end_reg         <= {1'b0, s2_start_reg} + {33'd0, s2_access_len_reg};
      s3_empty_reg       <= (s2_access_len_reg == 32'd0);
      s3_invalid_reg     <= s2_invalid_reg;
      s3_rnr_reg         <= s2_rnr_reg;
      s3_access_reg      <= s2_too_long_reg || ((s2_access_len_reg != 32'd0) && s2_entry_fault);
      s3_entry_reg       <= s2_region;
    end
  end

  // ==========================================================================
  // S4: BOUNDS AND TRANSLATION
  // ==========================================================================

  // Packets wait for their pages in a translation queue, in arrival order,
  // so a run of cache hits takes one packet a cycle and a miss holds only
  // the packets behind it.
  localparam S4_W = CONN_W + `VTR_GEN_W + `VTR_OPC_W + 8 + `VTR_PSN_W + `VTR_MSG_ID_W +
      `VTR_LEN_W + `VTR_KEY_W + `VTR_ADDR_W + 1 + 13 + ADDR_W + 6 + 7 + `VTR_KEY_W +
      `VTR_ADDR_W + `VTR_REGION_W + `VTR_ADDR_W + `VTR_ADDR_W + `VTR_PAGE_W + 4;

  wire                        s4_valid;
  wire                        s5_take;
  wire                        s4_resolve_ok;
  wire                        s4_resolve_error;
  wire [`VTR_PLC_FRAME_W-1:0] s4_frame_first;
  wire [`VTR_PLC_FRAME_W-1:0] s4_frame_last;
  wire [          CONN_W-1:0] s4_conn;
  wire [      `VTR_GEN_W-1:0] s4_gen;
  wire [      `VTR_OPC_W-1:0] s4_opcode;
  wire [                 7:0] s4_flags;
  wire [      `VTR_PSN_W-1:0] s4_psn;
  wire [   `VTR_MSG_ID_W-1:0] s4_msg_id;
  wire [      `VTR_LEN_W-1:0] s4_msg_len;
  wire [      `VTR_KEY_W-1:0] s4_key;
  wire [     `VTR_ADDR_W-1:0] s4_vaddr;
  wire                        s4_ecn;
  wire [                12:0] s4_len;
  wire [          ADDR_W-1:0] s4_beat;
  wire [                 5:0] s4_byte;
  wire [                 6:0] s4_frame_beats;
  wire [      `VTR_KEY_W-1:0] s4_sink_key;
  wire [     `VTR_ADDR_W-1:0] s4_sink_vaddr;
  wire [   `VTR_REGION_W-1:0] s4_region;
  wire [     `VTR_ADDR_W-1:0] s4_start;
  wire [     `VTR_ADDR_W-1:0] s4_boundary;  // next 4 KiB boundary
  wire [     `VTR_PAGE_W-1:0] s4_page;
  wire                        s4_write;  // has host writes
  wire                        s4_invalid;
  wire                        s4_rnr;
  wire                        s4_access;
  wire [            S4_W-1:0] s4_data;
  wire                        s3_bounds_fault;
  wire                        s3_fault;
  wire                        s3_write;
  wire [     `VTR_ADDR_W-1:0] s3_last_byte;
  wire [            S4_W-1:0] s3_data;
  wire                        queue_ready;
  wire                        queue_dereg_hit;

  assign s3_bounds_fault = !s3_empty_reg &&
      ((s3_start_reg < s3_entry_reg[`VTR_PLC_REG_BASE]) ||
       (s3_end_reg > s3_entry_reg[`VTR_PLC_REG_END]));
  assign s3_fault = s3_invalid_reg || s3_rnr_reg || s3_access_reg || s3_bounds_fault;
  assign s3_write = !s3_fault && !s3_empty_reg && (s3_opcode_reg != `VTR_OPC_READ_REQ);
  assign s3_last_byte = s3_end_reg[63:0] - 64'd1;
  assign s3_advance = s3_valid_reg && queue_ready;
  assign s3_data = {
    s3_conn_reg,
    s3_gen_reg,
    s3_opcode_reg,
    s3_flags_reg,
    s3_psn_reg,
    s3_msg_id_reg,
    s3_msg_len_reg,
    s3_key_reg,
    s3_vaddr_reg,
    s3_ecn_reg,
    s3_len_reg,
    s3_beat_reg,
    s3_byte_reg,
    s3_frame_beats_reg,
    s3_sink_key_reg,
    s3_sink_vaddr_reg,
    s3_region_reg,
    s3_start_reg,
    {s3_start_reg[63:12] + 52'd1, 12'd0},
    s3_entry_reg[`VTR_PLC_REG_PAGE],
    s3_write,
    s3_invalid_reg,
    s3_rnr_reg,
    s3_access_reg || s3_bounds_fault
  };
  assign {s4_conn, s4_gen, s4_opcode, s4_flags, s4_psn, s4_msg_id, s4_msg_len, s4_key, s4_vaddr,
          s4_ecn, s4_len, s4_beat, s4_byte, s4_frame_beats, s4_sink_key, s4_sink_vaddr,
          s4_region, s4_start, s4_boundary, s4_page, s4_write, s4_invalid, s4_rnr,
          s4_access} = s4_data;

  vtr_plc_xpipe #(
      .DEPTH (XLAT_DEPTH),
      .DATA_W(S4_W)
  ) queue (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (s3_valid_reg),
      .s_ready      (queue_ready),
      .s_skip       (!s3_write),
      .s_region     (s3_region_reg),
      .s_page       (s3_entry_reg[`VTR_PLC_REG_PAGE]),
      .s_base       (s3_entry_reg[`VTR_PLC_REG_BASE]),
      .s_table      (s3_entry_reg[`VTR_PLC_REG_TABLE]),
      .s_vpn_first  (vpn_of(s3_start_reg, s3_entry_reg[`VTR_PLC_REG_PAGE])),
      .s_vpn_last   (vpn_of(s3_last_byte, s3_entry_reg[`VTR_PLC_REG_PAGE])),
      .s_data       (s3_data),
      .m_valid      (s4_valid),
      .m_ready      (s5_take),
      .m_ok         (s4_resolve_ok),
      .m_error      (s4_resolve_error),
      .m_frame_first(s4_frame_first),
      .m_frame_last (s4_frame_last),
      .m_data       (s4_data),
      .m_look_valid (m_look_valid),
      .m_look_ready (m_look_ready),
      .m_look_region(m_look_region),
      .m_look_vpn   (m_look_vpn),
      .s_hit_valid  (s_hit_valid),
      .s_hit        (s_hit),
      .s_hit_frame  (s_hit_frame),
      .m_walk_valid (m_walk_valid),
      .m_walk_ready (m_walk_ready),
      .m_walk_region(m_walk_region),
      .m_walk_vpn   (m_walk_vpn),
      .m_walk_page  (m_walk_page),
      .m_walk_base  (m_walk_base),
      .m_walk_table (m_walk_table),
      .s_done_valid (s_done_valid),
      .s_done_region(s_done_region),
      .s_done_vpn   (s_done_vpn),
      .s_done_ok    (s_done_ok),
      .s_done_error (s_done_error),
      .s_done_frame (s_done_frame),
      .probe_region (dereg_region),
      .probe_hit    (queue_dereg_hit),
      .count        ()
  );

  // PAGE AFTER EACH WRITTEN ACCESS
  wire [`VTR_ADDR_W-1:0] s3_page_mask;

  assign s3_page_mask  = mask_of(s3_entry_reg[`VTR_PLC_REG_PAGE]);
  assign m_ahead_valid = s3_advance && s3_write;
  assign m_ahead_key   = s3_check_key_reg;
  assign m_ahead_vaddr = (s3_last_byte | s3_page_mask) + 64'd1;

  // WRITE PLAN
  // Physical addresses of the access start and of the next 4 KiB boundary,
  // and the realignment between the ingress buffer and the host beats.
  wire [63:0] page_mask;
  wire [63:0] phys_first;
  wire [63:0] phys_second;
  wire [13:0] span;
  wire [6:0] beats;
  wire [6:0] room;
  wire [6:0] beats_first;
  wire [5:0] shift;
  wire [ADDR_W-1:0] first_beat;
  wire [6:0] end_byte;
  wire [JOB_W-1:0] job;

  assign page_mask = mask_of(s4_page);
  assign phys_first = ({s4_frame_first, 12'd0} & ~page_mask) | (s4_start & page_mask);
  assign phys_second = ({s4_frame_last, 12'd0} & ~page_mask) | (s4_boundary & page_mask);
  assign span = {8'd0, s4_start[5:0]} + {1'b0, s4_len} + 14'd63;
  assign beats = span[12:6];
  assign room = 7'd64 - {1'b0, phys_first[11:6]};
  assign beats_first = (beats < room) ? beats : room;
  assign shift = s4_byte - s4_start[5:0];
  assign first_beat = s4_beat - {{(ADDR_W - 1) {1'b0}}, (s4_byte < s4_start[5:0])};
  assign end_byte = {1'b0, s4_start[5:0] + s4_len[5:0] - 6'd1} + 7'd1;
  assign job = {
    1'b0,
    s4_len,
    s4_start[5:0],
    phys_first[63:6],
    phys_second[63:6],
    beats,
    beats_first,
    first_beat,
    shift,
    end_byte,
    s4_frame_beats
  };

  // ==========================================================================
  // S5: DECISION
  // ==========================================================================

  wire decide_dereg_hit;

  vtr_plc_decide #(
      .CONN_COUNT(CONN_COUNT),
      .ADDR_W    (ADDR_W),
      .JOB_W     (JOB_W),
      .FENCE_W   (FENCE_W)
  ) decide (
      .clk                 (clk),
      .rst                 (rst),
      .s_valid             (s4_valid),
      .s_ready             (s5_take),
      .s_conn              (s4_conn),
      .s_gen               (s4_gen),
      .s_opcode            (s4_opcode),
      .s_flags             (s4_flags),
      .s_psn               (s4_psn),
      .s_msg_id            (s4_msg_id),
      .s_msg_len           (s4_msg_len),
      .s_key               (s4_key),
      .s_vaddr             (s4_vaddr),
      .s_ecn               (s4_ecn),
      .s_sink_key          (s4_sink_key),
      .s_sink_vaddr        (s4_sink_vaddr),
      .s_region            (s4_region),
      .s_write             (s4_write),
      .s_resolve_ok        (s4_resolve_ok),
      .s_resolve_error     (s4_resolve_error),
      .s_invalid           (s4_invalid),
      .s_rnr               (s4_rnr),
      .s_access            (s4_access),
      .s_split             ((beats > beats_first)),
      .s_job               (job),
      .s_verdict_valid     (s_verdict_valid),
      .s_verdict_ready     (s_verdict_ready),
      .s_verdict_code      (s_verdict_code),
      .s_verdict_expected  (s_verdict_expected),
      .s_verdict_bitmap    (s_verdict_bitmap),
      .s_verdict_gap_opened(s_verdict_gap_opened),
      .s_verdict_gap_closed(s_verdict_gap_closed),
      .s_verdict_stale     (s_verdict_stale),
      .s_verdict_barred    (s_verdict_barred),
      .m_decide_valid      (m_decide_valid),
      .m_decide_ready      (m_decide_ready),
      .m_decide_commit     (m_decide_commit),
      .m_decide_mark       (m_decide_mark),
      .m_rslot_valid       (m_rslot_valid),
      .m_rslot_ready       (m_rslot_ready),
      .m_rslot_conn        (m_rslot_conn),
      .m_rslot_gen         (m_rslot_gen),
      .m_rslot_expected    (m_rslot_expected),
      .m_rslot_psn         (m_rslot_psn),
      .m_rslot_msg_id      (m_rslot_msg_id),
      .m_rslot_key         (m_rslot_key),
      .m_rslot_vaddr       (m_rslot_vaddr),
      .m_rslot_len         (m_rslot_len),
      .m_rslot_sink_key    (m_rslot_sink_key),
      .m_rslot_sink_vaddr  (m_rslot_sink_vaddr),
      .s_rslot_valid       (s_rslot_valid),
      .s_rslot_ready       (s_rslot_ready),
      .s_rslot_granted     (s_rslot_granted),
      .s_rslot_slot        (s_rslot_slot),
      .m_nak_valid         (m_nak_valid),
      .m_nak_ready         (m_nak_ready),
      .m_nak_conn          (m_nak_conn),
      .m_nak_gen           (m_nak_gen),
      .m_nak_psn           (m_nak_psn),
      .m_nak_syndrome      (m_nak_syndrome),
      .m_dup_valid         (m_dup_valid),
      .m_dup_ready         (m_dup_ready),
      .m_dup_conn          (m_dup_conn),
      .m_dup_gen           (m_dup_gen),
      .m_drop_valid        (m_drop_valid),
      .m_drop_cause        (m_drop_cause),
      .pend_free           (pend_free),
      .pend_reserve        (pend_reserve),
      .m_job_valid         (m_job_valid),
      .m_job_ready         (m_job_ready),
      .m_job_data          (m_job_data),
      .m_fence_valid       (m_fence_valid),
      .m_fence_ready       (m_fence_ready),
      .m_fence_data        (m_fence_data),
      .dereg_active        (dereg_active),
      .dereg_region        (dereg_region),
      .dereg_hit           (decide_dereg_hit)
  );

  assign admit_busy = (s2_valid_reg && (s2_check_key_reg[`VTR_KEY_INDEX] == dereg_region)) ||
      (s3_valid_reg && (s3_region_reg == dereg_region)) ||
      queue_dereg_hit ||
      decide_dereg_hit;

endmodule
