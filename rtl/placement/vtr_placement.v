// Placement and protection: region checks, translation, admission, host writes and the write fence.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_placement #(
    parameter CONN_COUNT    = `VTR_CONN_MAX,
    parameter INGRESS_BEATS = `VTR_INGRESS_BYTES / `VTR_BEAT_BYTES,
    parameter FENCE_DEPTH   = 64,
    parameter CONN_W        = $clog2(CONN_COUNT),                    // derived
    parameter ADDR_W        = $clog2(INGRESS_BEATS)                  // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // COMMANDS
    input  wire                      s_cmd_valid,
    output wire                      s_cmd_ready,
    input  wire [`VTR_PLC_CMD_W-1:0] s_cmd_op,
    input  wire [        CONN_W-1:0] s_cmd_conn,
    input  wire [ `VTR_REGION_W-1:0] s_cmd_region,
    input  wire [    `VTR_ACC_W-1:0] s_cmd_rights,
    input  wire [   `VTR_PAGE_W-1:0] s_cmd_page,
    input  wire [    `VTR_KEY_W-1:0] s_cmd_key,
    input  wire [     `VTR_PD_W-1:0] s_cmd_pd,
    input  wire [   `VTR_ADDR_W-1:0] s_cmd_base,
    input  wire [   `VTR_ADDR_W-1:0] s_cmd_length,
    input  wire [   `VTR_ADDR_W-1:0] s_cmd_table,
    input  wire [    `VTR_MTU_W-1:0] s_cmd_mtu,
    output wire                      m_cmd_done_valid,
    output wire [ `VTR_PLC_ST_W-1:0] m_cmd_status,

    // LOOK-AHEAD HINTS
    input  wire                   s_xlat_hint_valid,
    output wire                   s_xlat_hint_ready,
    input  wire [     CONN_W-1:0] s_xlat_hint_conn,
    input  wire [ `VTR_GEN_W-1:0] s_xlat_hint_gen,
    input  wire [ `VTR_KEY_W-1:0] s_xlat_hint_key,
    input  wire [`VTR_ADDR_W-1:0] s_xlat_hint_vaddr,
    input  wire [           12:0] s_xlat_hint_len,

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

    // INGRESS BUFFER
    output wire                        ingress_rd_en,
    output wire [          ADDR_W-1:0] ingress_rd_addr,
    input  wire [`VTR_AXIS_DATA_W-1:0] ingress_rd_data,
    output wire                        m_ingress_free_valid,
    input  wire                        m_ingress_free_ready,
    output wire [                 6:0] m_ingress_free_beats,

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
    input  wire                      s_verdict_stale,
    input  wire                      s_verdict_barred,
    output wire                      m_decide_valid,
    input  wire                      m_decide_ready,
    output wire                      m_decide_commit,
    output wire                      m_decide_mark,

    // WORK-QUEUE FETCH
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
    output wire                      m_rslot_valid,
    input  wire                      m_rslot_ready,
    output wire [        CONN_W-1:0] m_rslot_conn,
    output wire [    `VTR_GEN_W-1:0] m_rslot_gen,
    output wire                      m_rslot_expected,
    output wire [    `VTR_PSN_W-1:0] m_rslot_psn,
    output wire [ `VTR_MSG_ID_W-1:0] m_rslot_msg_id,
    output wire [    `VTR_KEY_W-1:0] m_rslot_key,
    output wire [   `VTR_ADDR_W-1:0] m_rslot_vaddr,
    output wire [    `VTR_LEN_W-1:0] m_rslot_len,
    output wire [    `VTR_KEY_W-1:0] m_rslot_sink_key,
    output wire [   `VTR_ADDR_W-1:0] m_rslot_sink_vaddr,
    input  wire                      s_rslot_valid,
    output wire                      s_rslot_ready,
    input  wire                      s_rslot_granted,
    input  wire [               9:0] s_rslot_slot,

    // ACK ENGINE
    output wire                     m_nak_valid,
    input  wire                     m_nak_ready,
    output wire [       CONN_W-1:0] m_nak_conn,
    output wire [   `VTR_GEN_W-1:0] m_nak_gen,
    output wire [   `VTR_PSN_W-1:0] m_nak_psn,
    output wire [   `VTR_SYN_W-1:0] m_nak_syndrome,
    output wire                     m_dup_ack_valid,
    input  wire                     m_dup_ack_ready,
    output wire [       CONN_W-1:0] m_dup_ack_conn,
    output wire [   `VTR_GEN_W-1:0] m_dup_ack_gen,
    output wire                     m_placed_valid,
    input  wire                     m_placed_ready,
    output wire [       CONN_W-1:0] m_placed_conn,
    output wire [   `VTR_GEN_W-1:0] m_placed_gen,
    output wire [   `VTR_PSN_W-1:0] m_placed_psn,
    output wire [   `VTR_OPC_W-1:0] m_placed_opcode,
    output wire [              7:0] m_placed_flags,
    output wire [`VTR_MSG_ID_W-1:0] m_placed_msg_id,
    output wire [   `VTR_LEN_W-1:0] m_placed_msg_len,
    output wire                     m_placed_ecn_ce,
    output wire [              9:0] m_placed_rslot,
    output wire [   `VTR_PSN_W-1:0] m_placed_snapshot_psn,
    output wire [`VTR_BITMAP_W-1:0] m_placed_snapshot_map,
    output wire                     m_placed_gap_changed,
    output wire                     m_placed_write_error,

    // STATISTICS
    output wire                   m_drop_valid,
    output wire [`VTR_DROP_W-1:0] m_drop_cause,

    // ACK ENGINE PENDING ENTRIES
    input  wire pend_free,
    output wire pend_reserve,

    // TRANSMIT CHECK
    input  wire                   s_txck_valid,
    output wire                   s_txck_ready,
    input  wire [     CONN_W-1:0] s_txck_conn,
    input  wire [ `VTR_GEN_W-1:0] s_txck_gen,
    input  wire [ `VTR_KEY_W-1:0] s_txck_key,
    input  wire [`VTR_ADDR_W-1:0] s_txck_vaddr,
    input  wire [           12:0] s_txck_len,
    input  wire                   s_txck_remote,
    output wire                   m_txck_valid,
    input  wire                   m_txck_ready,
    output wire                   m_txck_ok,
    output wire                   m_txck_error,       // a page walk failed on the host
    output wire [`VTR_ADDR_W-1:0] m_txck_paddr,
    output wire [`VTR_ADDR_W-1:0] m_txck_paddr_next,
    output wire [`VTR_PAGE_W-1:0] m_txck_page,

    // HOST PORT
    output wire         m_walk_ar_valid,
    input  wire         m_walk_ar_ready,
    output wire [ 63:0] m_walk_ar_addr,
    output wire [  8:0] m_walk_ar_bytes,
    output wire [  7:0] m_walk_ar_cookie,
    input  wire         s_walk_r_valid,
    output wire         s_walk_r_ready,
    input  wire [  7:0] s_walk_r_cookie,
    input  wire [511:0] s_walk_r_data,
    input  wire         s_walk_r_last,
    input  wire         s_walk_r_error,
    output wire         m_place_aw_valid,
    input  wire         m_place_aw_ready,
    output wire [ 63:0] m_place_aw_addr,
    output wire [  7:0] m_place_aw_len,
    output wire         m_place_w_valid,
    input  wire         m_place_w_ready,
    output wire [511:0] m_place_w_data,
    output wire [ 63:0] m_place_w_strb,
    output wire         m_place_w_last,
    input  wire         s_place_b_valid,
    output wire         s_place_b_ready,
    input  wire         s_place_b_error
);

  // SIZES
  localparam JOB_W = 1 + 13 + 6 + 58 + 58 + 7 + 7 + ADDR_W + 6 + 7 + 7;
  localparam FENCE_W = CONN_W + `VTR_GEN_W + 24 + 8 + 8 + 32 + 32 + 1 + 10 + 24 + 64 + 1 + 2;
  localparam FENCE_COUNT_W = $clog2(FENCE_DEPTH + 1);
  localparam RW = `VTR_REGION_W;
  localparam VW = `VTR_PLC_VPN_W;
  localparam FW = `VTR_PLC_FRAME_W;
  localparam WALKS = 32;

  // TABLES AND COMMANDS
  wire                       admit_region_re;
  wire [             RW-1:0] admit_region_addr;
  wire [ `VTR_PLC_REG_W-1:0] admit_region_data;
  wire                       tx_region_re;
  wire [             RW-1:0] tx_region_addr;
  wire [ `VTR_PLC_REG_W-1:0] tx_region_data;
  wire                       hint_region_re;
  wire [             RW-1:0] hint_region_addr;
  wire [ `VTR_PLC_REG_W-1:0] hint_region_data;
  wire                       admit_conn_re;
  wire [         CONN_W-1:0] admit_conn_addr;
  wire [`VTR_PLC_CONN_W-1:0] admit_conn_data;
  wire                       tx_conn_re;
  wire [         CONN_W-1:0] tx_conn_addr;
  wire [`VTR_PLC_CONN_W-1:0] tx_conn_data;
  wire                       dereg_active;
  wire [             RW-1:0] dereg_region;
  wire                       tlb_flush;
  wire                       walk_busy;
  wire                       admit_busy;
  wire [  FENCE_COUNT_W-1:0] fence_count;
  wire                       fence_pop;

  vtr_plc_region #(
      .CONN_COUNT(CONN_COUNT),
      .FENCE_W   (FENCE_COUNT_W)
  ) region (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_ready      (s_cmd_ready),
      .s_cmd_op         (s_cmd_op),
      .s_cmd_conn       (s_cmd_conn),
      .s_cmd_region     (s_cmd_region),
      .s_cmd_rights     (s_cmd_rights),
      .s_cmd_page       (s_cmd_page),
      .s_cmd_key        (s_cmd_key),
      .s_cmd_pd         (s_cmd_pd),
      .s_cmd_base       (s_cmd_base),
      .s_cmd_length     (s_cmd_length),
      .s_cmd_table      (s_cmd_table),
      .s_cmd_mtu        (s_cmd_mtu),
      .m_cmd_done_valid (m_cmd_done_valid),
      .m_cmd_status     (m_cmd_status),
      .admit_region_re  (admit_region_re),
      .admit_region_addr(admit_region_addr),
      .admit_region_data(admit_region_data),
      .tx_region_re     (tx_region_re),
      .tx_region_addr   (tx_region_addr),
      .tx_region_data   (tx_region_data),
      .hint_region_re   (hint_region_re),
      .hint_region_addr (hint_region_addr),
      .hint_region_data (hint_region_data),
      .admit_conn_re    (admit_conn_re),
      .admit_conn_addr  (admit_conn_addr),
      .admit_conn_data  (admit_conn_data),
      .tx_conn_re       (tx_conn_re),
      .tx_conn_addr     (tx_conn_addr),
      .tx_conn_data     (tx_conn_data),
      .dereg_active     (dereg_active),
      .dereg_region     (dereg_region),
      .tlb_flush        (tlb_flush),
      .walk_busy        (walk_busy),
      .admit_busy       (admit_busy),
      .fence_count      (fence_count),
      .fence_pop        (fence_pop)
  );

  // TRANSLATION CACHE AND WALKER
  wire [      2:0] look_valid;
  wire [      2:0] look_ready;
  wire [ 3*RW-1:0] look_region;
  wire [ 3*VW-1:0] look_vpn;
  wire [      2:0] hit_valid;
  wire             hit;
  wire [   FW-1:0] hit_frame;
  wire [      2:0] walk_valid;
  wire [      2:0] walk_ready;
  wire [ 3*RW-1:0] walk_region;
  wire [ 3*VW-1:0] walk_vpn;
  wire [      5:0] walk_page;
  wire [    191:0] walk_base;
  wire [    173:0] walk_table;
  wire             done_valid;
  wire [   RW-1:0] done_region;
  wire [   VW-1:0] done_vpn;
  wire             done_ok;
  wire             done_error;
  wire [   FW-1:0] done_frame;
  wire [WALKS-1:0] walk_pending;

  vtr_plc_xlat #(
      .WALKS(WALKS)
  ) xlat (
      .clk             (clk),
      .rst             (rst),
      .enable          (init_done),
      .s_look_valid    (look_valid),
      .s_look_ready    (look_ready),
      .s_look_region   (look_region),
      .s_look_vpn      (look_vpn),
      .m_hit_valid     (hit_valid),
      .m_hit           (hit),
      .m_hit_frame     (hit_frame),
      .s_walk_valid    (walk_valid),
      .s_walk_ready    (walk_ready),
      .s_walk_region   (walk_region),
      .s_walk_vpn      (walk_vpn),
      .s_walk_page     (walk_page),
      .s_walk_base     (walk_base),
      .s_walk_table    (walk_table),
      .m_done_valid    (done_valid),
      .m_done_region   (done_region),
      .m_done_vpn      (done_vpn),
      .m_done_ok       (done_ok),
      .m_done_error    (done_error),
      .m_done_frame    (done_frame),
      .m_walk_ar_valid (m_walk_ar_valid),
      .m_walk_ar_ready (m_walk_ar_ready),
      .m_walk_ar_addr  (m_walk_ar_addr),
      .m_walk_ar_bytes (m_walk_ar_bytes),
      .m_walk_ar_cookie(m_walk_ar_cookie),
      .s_walk_r_valid  (s_walk_r_valid),
      .s_walk_r_ready  (s_walk_r_ready),
      .s_walk_r_cookie (s_walk_r_cookie),
      .s_walk_r_data   (s_walk_r_data),
      .s_walk_r_last   (s_walk_r_last),
      .s_walk_r_error  (s_walk_r_error),
      .dereg_active    (dereg_active),
      .dereg_region    (dereg_region),
      .flush           (tlb_flush),
      .walk_busy       (walk_busy),
      .walk_pending    (walk_pending)
  );

  // HINTS
  // Candidates are the bytes of each parser hint's packet, of each receive
  // buffer as its descriptor answer arrives, the pages after each written
  // access and the second page after each transmit check.
  wire                   ahead_valid;
  wire [ `VTR_KEY_W-1:0] ahead_key;
  wire [`VTR_ADDR_W-1:0] ahead_vaddr;
  wire                   tx_ahead_valid;
  wire [ `VTR_KEY_W-1:0] tx_ahead_key;
  wire [`VTR_ADDR_W-1:0] tx_ahead_vaddr;
  wire                   candidate_valid;
  wire                   candidate_ready;
  wire [ `VTR_KEY_W-1:0] candidate_key;
  wire [`VTR_ADDR_W-1:0] candidate_vaddr;
  wire [           15:0] candidate_span;
  wire                   parser_ready;

  assign s_xlat_hint_ready = init_done && parser_ready;

  vtr_plc_ahead ahead (
      .clk            (clk),
      .rst            (rst),
      .s_parser_valid (s_xlat_hint_valid && init_done),
      .s_parser_ready (parser_ready),
      .s_parser_key   (s_xlat_hint_key),
      .s_parser_vaddr (s_xlat_hint_vaddr),
      .s_parser_len   (s_xlat_hint_len),
      .s_buffer_valid (s_rdesc_valid && s_rdesc_ready && s_rdesc_hit),
      .s_buffer_key   (s_rdesc_key),
      .s_buffer_vaddr (s_rdesc_addr),
      .s_buffer_length(s_rdesc_length),
      .s_access_valid (ahead_valid),
      .s_access_key   (ahead_key),
      .s_access_vaddr (ahead_vaddr),
      .s_transmit_valid(tx_ahead_valid),
      .s_transmit_key (tx_ahead_key),
      .s_transmit_vaddr(tx_ahead_vaddr),
      .m_valid        (candidate_valid),
      .m_ready        (candidate_ready),
      .m_key          (candidate_key),
      .m_vaddr        (candidate_vaddr),
      .m_span         (candidate_span),
      .dereg_active   (dereg_active)
  );

  vtr_plc_hint hint_path (
      .clk          (clk),
      .rst          (rst),
      .enable       (init_done),
      .s_hint_valid (candidate_valid),
      .s_hint_ready (candidate_ready),
      .s_hint_key   (candidate_key),
      .s_hint_vaddr (candidate_vaddr),
      .s_hint_span  (candidate_span),
      .region_re    (hint_region_re),
      .region_addr  (hint_region_addr),
      .region_data  (hint_region_data),
      .m_look_valid (look_valid[2]),
      .m_look_ready (look_ready[2]),
      .m_look_region(look_region[2*RW+:RW]),
      .m_look_vpn   (look_vpn[2*VW+:VW]),
      .s_hit_valid  (hit_valid[2]),
      .s_hit        (hit),
      .m_walk_valid (walk_valid[2]),
      .m_walk_ready (walk_ready[2]),
      .m_walk_region(walk_region[2*RW+:RW]),
      .m_walk_vpn   (walk_vpn[2*VW+:VW]),
      .m_walk_page  (walk_page[4+:2]),
      .m_walk_base  (walk_base[128+:64]),
      .m_walk_table (walk_table[116+:58]),
      .dereg_active (dereg_active),
      .dereg_region (dereg_region)
  );

  wire [CONN_W+`VTR_GEN_W-1:0] unused_hint;
  assign unused_hint = {s_xlat_hint_conn, s_xlat_hint_gen};

  // ADMISSION
  wire               job_valid;
  wire               job_ready;
  wire [  JOB_W-1:0] job_data;
  wire               fence_valid;
  wire               fence_ready;
  wire [FENCE_W-1:0] fence_data;

  vtr_plc_admit #(
      .CONN_COUNT(CONN_COUNT),
      .ADDR_W    (ADDR_W)
  ) admit (
      .clk                 (clk),
      .rst                 (rst),
      .enable              (init_done),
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
      .m_lookup_valid      (m_lookup_valid),
      .m_lookup_ready      (m_lookup_ready),
      .m_lookup_conn       (m_lookup_conn),
      .m_lookup_psn        (m_lookup_psn),
      .m_lookup_gen        (m_lookup_gen),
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
      .conn_re             (admit_conn_re),
      .conn_addr           (admit_conn_addr),
      .conn_data           (admit_conn_data),
      .region_re           (admit_region_re),
      .region_addr         (admit_region_addr),
      .region_data         (admit_region_data),
      .m_look_valid        (look_valid[0]),
      .m_look_ready        (look_ready[0]),
      .m_look_region       (look_region[0*RW+:RW]),
      .m_look_vpn          (look_vpn[0*VW+:VW]),
      .s_hit_valid         (hit_valid[0]),
      .s_hit               (hit),
      .s_hit_frame         (hit_frame),
      .m_walk_valid        (walk_valid[0]),
      .m_walk_ready        (walk_ready[0]),
      .m_walk_region       (walk_region[0*RW+:RW]),
      .m_walk_vpn          (walk_vpn[0*VW+:VW]),
      .m_walk_page         (walk_page[0*2+:2]),
      .m_walk_base         (walk_base[0*64+:64]),
      .m_walk_table        (walk_table[0*58+:58]),
      .s_done_valid        (done_valid),
      .s_done_region       (done_region),
      .s_done_vpn          (done_vpn),
      .s_done_ok           (done_ok),
      .s_done_error        (done_error),
      .s_done_frame        (done_frame),
      .m_nak_valid         (m_nak_valid),
      .m_nak_ready         (m_nak_ready),
      .m_nak_conn          (m_nak_conn),
      .m_nak_gen           (m_nak_gen),
      .m_nak_psn           (m_nak_psn),
      .m_nak_syndrome      (m_nak_syndrome),
      .m_dup_valid         (m_dup_ack_valid),
      .m_dup_ready         (m_dup_ack_ready),
      .m_dup_conn          (m_dup_ack_conn),
      .m_dup_gen           (m_dup_ack_gen),
      .m_drop_valid        (m_drop_valid),
      .m_drop_cause        (m_drop_cause),
      .pend_free           (pend_free),
      .pend_reserve        (pend_reserve),
      .m_job_valid         (job_valid),
      .m_job_ready         (job_ready),
      .m_job_data          (job_data),
      .m_fence_valid       (fence_valid),
      .m_fence_ready       (fence_ready),
      .m_fence_data        (fence_data),
      .m_ahead_valid       (ahead_valid),
      .m_ahead_key         (ahead_key),
      .m_ahead_vaddr       (ahead_vaddr),
      .dereg_active        (dereg_active),
      .dereg_region        (dereg_region),
      .admit_busy          (admit_busy)
  );

  // TRANSMIT CHECK
  vtr_plc_txck #(
      .CONN_COUNT(CONN_COUNT)
  ) txck (
      .clk              (clk),
      .rst              (rst),
      .enable           (init_done),
      .s_txck_valid     (s_txck_valid),
      .s_txck_ready     (s_txck_ready),
      .s_txck_conn      (s_txck_conn),
      .s_txck_gen       (s_txck_gen),
      .s_txck_key       (s_txck_key),
      .s_txck_vaddr     (s_txck_vaddr),
      .s_txck_len       (s_txck_len),
      .s_txck_remote    (s_txck_remote),
      .m_txck_valid     (m_txck_valid),
      .m_txck_ready     (m_txck_ready),
      .m_txck_ok        (m_txck_ok),
      .m_txck_error     (m_txck_error),
      .m_txck_paddr     (m_txck_paddr),
      .m_txck_paddr_next(m_txck_paddr_next),
      .m_txck_page      (m_txck_page),
      .m_ahead_valid    (tx_ahead_valid),
      .m_ahead_key      (tx_ahead_key),
      .m_ahead_vaddr    (tx_ahead_vaddr),
      .conn_re          (tx_conn_re),
      .conn_addr        (tx_conn_addr),
      .conn_data        (tx_conn_data),
      .region_re        (tx_region_re),
      .region_addr      (tx_region_addr),
      .region_data      (tx_region_data),
      .m_look_valid     (look_valid[1]),
      .m_look_ready     (look_ready[1]),
      .m_look_region    (look_region[1*RW+:RW]),
      .m_look_vpn       (look_vpn[1*VW+:VW]),
      .s_hit_valid      (hit_valid[1]),
      .s_hit            (hit),
      .s_hit_frame      (hit_frame),
      .m_walk_valid     (walk_valid[1]),
      .m_walk_ready     (walk_ready[1]),
      .m_walk_region    (walk_region[1*RW+:RW]),
      .m_walk_vpn       (walk_vpn[1*VW+:VW]),
      .m_walk_page      (walk_page[1*2+:2]),
      .m_walk_base      (walk_base[1*64+:64]),
      .m_walk_table     (walk_table[1*58+:58]),
      .s_done_valid     (done_valid),
      .s_done_region    (done_region),
      .s_done_vpn       (done_vpn),
      .s_done_ok        (done_ok),
      .s_done_error     (done_error),
      .s_done_frame     (done_frame),
      .dereg_active     (dereg_active),
      .dereg_region     (dereg_region)
  );

  // WRITE ENGINE
  vtr_plc_write #(
      .ADDR_W(ADDR_W)
  ) write_engine (
      .clk                 (clk),
      .rst                 (rst),
      .s_job_valid         (job_valid),
      .s_job_ready         (job_ready),
      .s_job_data          (job_data),
      .ingress_rd_en       (ingress_rd_en),
      .ingress_rd_addr     (ingress_rd_addr),
      .ingress_rd_data     (ingress_rd_data),
      .m_ingress_free_valid(m_ingress_free_valid),
      .m_ingress_free_ready(m_ingress_free_ready),
      .m_ingress_free_beats(m_ingress_free_beats),
      .m_place_aw_valid    (m_place_aw_valid),
      .m_place_aw_ready    (m_place_aw_ready),
      .m_place_aw_addr     (m_place_aw_addr),
      .m_place_aw_len      (m_place_aw_len),
      .m_place_w_valid     (m_place_w_valid),
      .m_place_w_ready     (m_place_w_ready),
      .m_place_w_data      (m_place_w_data),
      .m_place_w_strb      (m_place_w_strb),
      .m_place_w_last      (m_place_w_last)
  );

  // WRITE FENCE
  vtr_plc_fence #(
      .CONN_W (CONN_W),
      .DEPTH  (FENCE_DEPTH),
      .FENCE_W(FENCE_W)
  ) fence (
      .clk                  (clk),
      .rst                  (rst),
      .s_entry_valid        (fence_valid),
      .s_entry_ready        (fence_ready),
      .s_entry_data         (fence_data),
      .m_place_b_valid_in   (s_place_b_valid),
      .m_place_b_ready_out  (s_place_b_ready),
      .m_place_b_error_in   (s_place_b_error),
      .count                (fence_count),
      .pop                  (fence_pop),
      .m_placed_valid       (m_placed_valid),
      .m_placed_ready       (m_placed_ready),
      .m_placed_conn        (m_placed_conn),
      .m_placed_gen         (m_placed_gen),
      .m_placed_psn         (m_placed_psn),
      .m_placed_opcode      (m_placed_opcode),
      .m_placed_flags       (m_placed_flags),
      .m_placed_msg_id      (m_placed_msg_id),
      .m_placed_msg_len     (m_placed_msg_len),
      .m_placed_ecn_ce      (m_placed_ecn_ce),
      .m_placed_rslot       (m_placed_rslot),
      .m_placed_snapshot_psn(m_placed_snapshot_psn),
      .m_placed_snapshot_map(m_placed_snapshot_map),
      .m_placed_gap_changed (m_placed_gap_changed),
      .m_placed_write_error (m_placed_write_error)
  );

  wire [WALKS-1:0] unused_pending;
  assign unused_pending = walk_pending;

endmodule
