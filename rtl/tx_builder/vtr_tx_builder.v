// Packet builder: data and ACK frames from pacer releases to the transmit stream.
`include "vtr_defs.vh"

module vtr_tx_builder #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter STAGING_BEATS = `VTR_STAGING_BYTES / `VTR_BEAT_BYTES,
    parameter SLOT_COUNT = 32,
    parameter COOKIE_COUNT = `VTR_TAG_MAX,
    parameter PACKET_QUEUE_DEPTH = 16,  // packets set up ahead of staging, a power of two
    parameter CONN_W = $clog2(CONN_COUNT)  // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // Global registers
    input wire [ 47:0] cfg_local_mac,
    input wire [ 31:0] cfg_local_ip4,
    input wire [127:0] cfg_local_ip6,
    input wire [ 15:0] cfg_udp_port,

    // Pacer
    input  wire              s_release_valid,
    output wire              s_release_ready,
    input  wire [CONN_W-1:0] s_release_conn,
    input  wire              s_ideal_valid,    // departure of each release, in release order
    input  wire [      39:0] s_ideal_cycle,
    input  wire [      15:0] s_ideal_late,     // release lateness
    input  wire [      39:0] time_now,         // the pacer's time base
    output wire              m_report_valid,
    input  wire              m_report_ready,
    output wire [CONN_W-1:0] m_report_conn,
    output wire [      15:0] m_report_bytes,
    output wire              m_report_more,
    output wire [      15:0] m_report_late,    // of the release reported

    // Context store, data client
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

    // Context store, snapshot client
    output wire                      m_sctx_req_valid,
    input  wire                      m_sctx_req_ready,
    output wire [`VTR_CTX_REC_W-1:0] m_sctx_req_rec,
    output wire [        CONN_W-1:0] m_sctx_req_conn,
    input  wire                      s_sctx_rsp_valid,
    output wire                      s_sctx_rsp_ready,
    input  wire [             511:0] s_sctx_rsp_data,

    // Context store, ACK client
    output wire                      m_actx_req_valid,
    input  wire                      m_actx_req_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_actx_req_op,
    output wire [`VTR_CTX_REC_W-1:0] m_actx_req_rec,
    output wire [        CONN_W-1:0] m_actx_req_conn,
    output wire [    `VTR_GEN_W-1:0] m_actx_req_gen,
    output wire [             511:0] m_actx_req_data,
    input  wire                      s_actx_rsp_valid,
    output wire                      s_actx_rsp_ready,
    input  wire [             511:0] s_actx_rsp_data,
    input  wire                      s_actx_rsp_mismatch,

    // Work-queue fetch, send descriptors and read response work
    output wire                      m_sdesc_valid,
    input  wire                      m_sdesc_ready,
    output wire [        CONN_W-1:0] m_sdesc_conn,
    output wire [    `VTR_GEN_W-1:0] m_sdesc_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_seq,
    output wire                      m_sdesc_take,
    output wire [    `VTR_PSN_W-1:0] m_sdesc_first_psn,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_send_seq,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_read_seq,
    input  wire                      s_sdesc_valid,
    output wire                      s_sdesc_ready,
    input  wire                      s_sdesc_hit,
    input  wire                      s_sdesc_read_response,
    input  wire [               7:0] s_sdesc_opcode,
    input  wire [    `VTR_LEN_W-1:0] s_sdesc_length,
    input  wire [   `VTR_ADDR_W-1:0] s_sdesc_laddr,
    input  wire [    `VTR_KEY_W-1:0] s_sdesc_lkey,
    input  wire [   `VTR_ADDR_W-1:0] s_sdesc_raddr,
    input  wire [    `VTR_KEY_W-1:0] s_sdesc_rkey,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_msg_id,
    input  wire [    `VTR_PSN_W-1:0] s_sdesc_first_psn,

    // Placement transmit check
    output wire                   m_txck_valid,
    input  wire                   m_txck_ready,
    output wire [     CONN_W-1:0] m_txck_conn,
    output wire [ `VTR_GEN_W-1:0] m_txck_gen,
    output wire [ `VTR_KEY_W-1:0] m_txck_key,
    output wire [`VTR_ADDR_W-1:0] m_txck_vaddr,
    output wire [           12:0] m_txck_len,
    output wire                   m_txck_remote,
    input  wire                   s_txck_valid,
    output wire                   s_txck_ready,
    input  wire                   s_txck_ok,
    input  wire                   s_txck_error,
    input  wire [`VTR_ADDR_W-1:0] s_txck_paddr,
    input  wire [`VTR_ADDR_W-1:0] s_txck_paddr_next,
    input  wire [`VTR_PAGE_W-1:0] s_txck_page,

    // Host port, payload client
    output wire         m_pay_ar_valid,
    input  wire         m_pay_ar_ready,
    output wire [ 63:0] m_pay_ar_addr,
    output wire [  8:0] m_pay_ar_bytes,
    output wire [  7:0] m_pay_ar_cookie,
    input  wire         s_pay_r_valid,
    output wire         s_pay_r_ready,
    input  wire [  7:0] s_pay_r_cookie,
    input  wire [511:0] s_pay_r_data,
    input  wire         s_pay_r_last,
    input  wire         s_pay_r_error,

    // Timer arming
    output wire              m_arm_valid,
    input  wire              m_arm_ready,
    output wire [CONN_W-1:0] m_arm_conn,

    // Transmit faults
    output wire                      m_fault_valid,
    input  wire                      m_fault_ready,
    output wire [        CONN_W-1:0] m_fault_conn,
    output wire [    `VTR_GEN_W-1:0] m_fault_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fault_seq,
    output wire [     `VTR_ST_W-1:0] m_fault_status,

    // Connections moved to error by the ACK engine, either side
    input  wire                  s_stop_valid,
    output wire                  s_stop_ready,
    input  wire [    CONN_W-1:0] s_stop_conn,
    input  wire [`VTR_GEN_W-1:0] s_stop_gen,
    input  wire                  s_rxstop_valid,
    output wire                  s_rxstop_ready,
    input  wire [    CONN_W-1:0] s_rxstop_conn,
    input  wire [`VTR_GEN_W-1:0] s_rxstop_gen,

    // Configuration writes of the register block that leave READY
    input wire                  state_stop,
    input wire [    CONN_W-1:0] state_stop_conn,
    input wire [`VTR_GEN_W-1:0] state_stop_gen,

    // ACK requests
    input  wire                  s_ackreq_valid,
    output wire                  s_ackreq_ready,
    input  wire [    CONN_W-1:0] s_ackreq_conn,
    input  wire [`VTR_GEN_W-1:0] s_ackreq_gen,
    input  wire [`VTR_SYN_W-1:0] s_ackreq_syndrome,
    input  wire [`VTR_PSN_W-1:0] s_ackreq_nak_psn,

    // Transmit stream
    output wire         m_axis_tx_tvalid,
    input  wire         m_axis_tx_tready,
    output wire [511:0] m_axis_tx_tdata,
    output wire [ 63:0] m_axis_tx_tkeep,
    output wire         m_axis_tx_tlast,

    // Statistics pulses
    output wire        stat_port_valid,  // data frame's first beat taken
    output wire [31:0] stat_port_late,   // cycles after its ideal departure
    output wire        stat_retransmit,  // retransmitted data frame sent
    output wire        stat_ack          // ACK or NAK frame sent
);

  localparam SLOT_W = $clog2(SLOT_COUNT);
  localparam STAGE_AW = $clog2(STAGING_BEATS);

  // INITIALIZATION
  // Work is taken once the stop table has been cleared.
  reg  init_done_reg;
  wire stop_init_done;
  always @(posedge clk) begin
    if (rst) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= stop_init_done;
    end
  end
  assign init_done = init_done_reg;

  // SEGMENTATION AND RECORD UPDATE
  wire                      pkt_rtx;
  wire [              39:0] pkt_ideal;
  wire                      setup_valid;
  wire                      setup_ready;
  wire [          1024-1:0] setup_header;
  wire [             7-1:0] setup_header_bytes;
  wire [            13-1:0] setup_payload_bytes;
  wire [            21-1:0] setup_vaddr;
  wire [            64-1:0] setup_paddr;
  wire [            64-1:0] setup_paddr_next;
  wire [   `VTR_PAGE_W-1:0] setup_page;
  wire [        CONN_W-1:0] setup_conn;
  wire [    `VTR_GEN_W-1:0] setup_gen;
  wire [`VTR_MSG_SEQ_W-1:0] setup_seq;
  wire                      setup_rtx;
  wire [            40-1:0] setup_ideal;

  wire                      pkt_valid;
  wire                      pkt_ready;
  wire [            1023:0] pkt_header;
  wire [               6:0] pkt_header_bytes;
  wire [              12:0] pkt_payload_bytes;
  wire [              20:0] pkt_vaddr;
  wire [              63:0] pkt_paddr;
  wire [              63:0] pkt_paddr_next;
  wire [   `VTR_PAGE_W-1:0] pkt_page;
  wire [        CONN_W-1:0] pkt_conn;
  wire [    `VTR_GEN_W-1:0] pkt_gen;
  wire [`VTR_MSG_SEQ_W-1:0] pkt_seq;
  wire                      access_fault_valid;
  wire                      access_fault_ready;
  wire [        CONN_W-1:0] access_fault_conn;
  wire [    `VTR_GEN_W-1:0] access_fault_gen;
  wire [`VTR_MSG_SEQ_W-1:0] access_fault_seq;
  wire                      access_fault_host;

  vtr_tx_segment #(
      .CONN_W(CONN_W)
  ) u_segment (
      .clk                 (clk),
      .rst                 (rst),
      .ready_to_run        (init_done_reg),
      .local_mac           (cfg_local_mac),
      .local_ip4           (cfg_local_ip4),
      .local_ip6           (cfg_local_ip6),
      .udp_port            (cfg_udp_port),
      .s_release_valid     (s_release_valid),
      .s_release_ready     (s_release_ready),
      .s_release_conn      (s_release_conn),
      .s_ideal_valid       (s_ideal_valid),
      .s_ideal_cycle       (s_ideal_cycle),
      .s_ideal_late        (s_ideal_late),
      .m_report_valid      (m_report_valid),
      .m_report_ready      (m_report_ready),
      .m_report_conn       (m_report_conn),
      .m_report_bytes      (m_report_bytes),
      .m_report_more       (m_report_more),
      .m_report_late       (m_report_late),
      .m_ctx_valid         (m_ctx_req_valid),
      .m_ctx_ready         (m_ctx_req_ready),
      .m_ctx_op            (m_ctx_req_op),
      .m_ctx_rec           (m_ctx_req_rec),
      .m_ctx_conn          (m_ctx_req_conn),
      .m_ctx_gen           (m_ctx_req_gen),
      .m_ctx_data          (m_ctx_req_data),
      .m_ctx_write_valid   (m_ctx_write_valid),
      .m_ctx_write_ready   (m_ctx_write_ready),
      .m_ctx_write_op      (m_ctx_write_op),
      .m_ctx_write_rec     (m_ctx_write_rec),
      .m_ctx_write_conn    (m_ctx_write_conn),
      .m_ctx_write_data    (m_ctx_write_data),
      .s_ctx_valid         (s_ctx_rsp_valid),
      .s_ctx_ready         (s_ctx_rsp_ready),
      .s_ctx_data          (s_ctx_rsp_data),
      .s_ctx_mismatch      (s_ctx_rsp_mismatch),
      .m_snap_valid        (m_sctx_req_valid),
      .m_snap_ready        (m_sctx_req_ready),
      .m_snap_rec          (m_sctx_req_rec),
      .m_snap_conn         (m_sctx_req_conn),
      .s_snap_valid        (s_sctx_rsp_valid),
      .s_snap_ready        (s_sctx_rsp_ready),
      .s_snap_data         (s_sctx_rsp_data),
      .m_desc_valid        (m_sdesc_valid),
      .m_desc_ready        (m_sdesc_ready),
      .m_desc_conn         (m_sdesc_conn),
      .m_desc_gen          (m_sdesc_gen),
      .m_desc_seq          (m_sdesc_seq),
      .m_desc_take         (m_sdesc_take),
      .m_desc_first_psn    (m_sdesc_first_psn),
      .m_desc_send_seq     (m_sdesc_send_seq),
      .m_desc_read_seq     (m_sdesc_read_seq),
      .s_desc_valid        (s_sdesc_valid),
      .s_desc_ready        (s_sdesc_ready),
      .s_desc_hit          (s_sdesc_hit),
      .s_desc_read_response(s_sdesc_read_response),
      .s_desc_opcode       (s_sdesc_opcode),
      .s_desc_length       (s_sdesc_length),
      .s_desc_laddr        (s_sdesc_laddr),
      .s_desc_lkey         (s_sdesc_lkey),
      .s_desc_raddr        (s_sdesc_raddr),
      .s_desc_rkey         (s_sdesc_rkey),
      .s_desc_msg_id       (s_sdesc_msg_id),
      .s_desc_first_psn    (s_sdesc_first_psn),
      .m_txck_valid        (m_txck_valid),
      .m_txck_ready        (m_txck_ready),
      .m_txck_conn         (m_txck_conn),
      .m_txck_gen          (m_txck_gen),
      .m_txck_key          (m_txck_key),
      .m_txck_vaddr        (m_txck_vaddr),
      .m_txck_len          (m_txck_len),
      .m_txck_remote       (m_txck_remote),
      .s_txck_valid        (s_txck_valid),
      .s_txck_ready        (s_txck_ready),
      .s_txck_ok           (s_txck_ok),
      .s_txck_error        (s_txck_error),
      .s_txck_paddr        (s_txck_paddr),
      .s_txck_paddr_next   (s_txck_paddr_next),
      .s_txck_page         (s_txck_page),
      .m_arm_valid         (m_arm_valid),
      .m_arm_ready         (m_arm_ready),
      .m_arm_conn          (m_arm_conn),
      .m_fault_valid       (access_fault_valid),
      .m_fault_ready       (access_fault_ready),
      .m_fault_conn        (access_fault_conn),
      .m_fault_gen         (access_fault_gen),
      .m_fault_seq         (access_fault_seq),
      .m_fault_host        (access_fault_host),
      .m_pkt_valid         (setup_valid),
      .m_pkt_ready         (setup_ready),
      .m_pkt_header        (setup_header),
      .m_pkt_header_bytes  (setup_header_bytes),
      .m_pkt_payload_bytes (setup_payload_bytes),
      .m_pkt_vaddr         (setup_vaddr),
      .m_pkt_paddr         (setup_paddr),
      .m_pkt_paddr_next    (setup_paddr_next),
      .m_pkt_page          (setup_page),
      .m_pkt_conn          (setup_conn),
      .m_pkt_gen           (setup_gen),
      .m_pkt_seq           (setup_seq),
      .m_pkt_rtx           (setup_rtx),
      .m_pkt_ideal         (setup_ideal),
      .pkt_held_count      ()
  );

  // PACKET QUEUE
  // Packets that are set up and reported wait here for staging space.
  localparam PACKET_W = 1024 + 7 + 13 + 21 + 64 + 64 + `VTR_PAGE_W + CONN_W + `VTR_GEN_W +
      `VTR_MSG_SEQ_W + 1 + 40;

  vtr_fifo #(
      .WIDTH(PACKET_W),
      .DEPTH(PACKET_QUEUE_DEPTH)
  ) u_packet_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(setup_valid),
      .s_ready(setup_ready),
      .s_data({
        setup_header,
        setup_header_bytes,
        setup_payload_bytes,
        setup_vaddr,
        setup_paddr,
        setup_paddr_next,
        setup_page,
        setup_conn,
        setup_gen,
        setup_seq,
        setup_rtx,
        setup_ideal
      }),
      .m_valid(pkt_valid),
      .m_ready(pkt_ready),
      .m_data({
        pkt_header,
        pkt_header_bytes,
        pkt_payload_bytes,
        pkt_vaddr,
        pkt_paddr,
        pkt_paddr_next,
        pkt_page,
        pkt_conn,
        pkt_gen,
        pkt_seq,
        pkt_rtx,
        pkt_ideal
      }),
      .count(),
      .almost_full()
  );

  // STAGING AND READ ENGINE
  wire [           SLOT_W-1:0] sum_ptr;
  wire                         sum_go;
  wire                         sum_header_read;
  wire [           SLOT_W-1:0] sum_header_slot;
  wire [               1023:0] sum_header_data;
  wire                         send_header_read;
  wire [           SLOT_W-1:0] send_header_slot;
  wire [               1023:0] send_header_data;
  wire [         STAGE_AW-1:0] sum_base;
  wire [                  6:0] sum_header_bytes;
  wire [                 12:0] sum_payload_bytes;
  wire [                  5:0] sum_align;
  wire                         sum_rd_valid;
  wire [         STAGE_AW-1:0] sum_rd_addr;
  wire                         sum_rd_grant;
  wire [                511:0] sum_rd_data;
  wire                         sum_done_valid;
  wire [           SLOT_W-1:0] sum_done_slot;
  wire [                 31:0] sum_done_crc;
  wire [                 15:0] sum_done_udp;
  wire [           SLOT_W-1:0] send_ptr;
  wire                         send_go;
  wire [         STAGE_AW-1:0] send_base;
  wire [                  6:0] send_header_bytes;
  wire [                 12:0] send_payload_bytes;
  wire [                  5:0] send_align;
  wire                         send_rd_valid;
  wire [         STAGE_AW-1:0] send_rd_addr;
  wire                         send_rd_grant;
  wire [                511:0] send_rd_data;
  wire [           SLOT_W-1:0] result_slot;
  wire [                 31:0] result_crc;
  wire [                 15:0] result_udp;
  wire                         result_error;
  wire                         result_rtx;
  wire [CONN_W+`VTR_GEN_W-1:0] result_owner;
  wire                         result_stopped;
  wire [                 39:0] result_ideal;
  wire                         free_valid;
  wire [           SLOT_W-1:0] free_slot;
  wire                         host_fault_valid;
  wire                         host_fault_ready;
  wire [           CONN_W-1:0] host_fault_conn;
  wire [       `VTR_GEN_W-1:0] host_fault_gen;
  wire [   `VTR_MSG_SEQ_W-1:0] host_fault_seq;

  vtr_tx_stage #(
      .CONN_W       (CONN_W),
      .STAGING_BEATS(STAGING_BEATS),
      .SLOT_COUNT   (SLOT_COUNT),
      .COOKIE_COUNT (COOKIE_COUNT)
  ) u_stage (
      .clk                (clk),
      .rst                (rst),
      .s_pkt_valid        (pkt_valid),
      .s_pkt_ready        (pkt_ready),
      .s_pkt_header       (pkt_header),
      .s_pkt_header_bytes (pkt_header_bytes),
      .s_pkt_payload_bytes(pkt_payload_bytes),
      .s_pkt_vaddr        (pkt_vaddr),
      .s_pkt_paddr        (pkt_paddr),
      .s_pkt_paddr_next   (pkt_paddr_next),
      .s_pkt_page         (pkt_page),
      .s_pkt_conn         (pkt_conn),
      .s_pkt_gen          (pkt_gen),
      .s_pkt_seq          (pkt_seq),
      .s_pkt_rtx          (pkt_rtx),
      .s_pkt_ideal        (pkt_ideal),
      .m_ar_valid         (m_pay_ar_valid),
      .m_ar_ready         (m_pay_ar_ready),
      .m_ar_addr          (m_pay_ar_addr),
      .m_ar_bytes         (m_pay_ar_bytes),
      .m_ar_cookie        (m_pay_ar_cookie),
      .s_r_valid          (s_pay_r_valid),
      .s_r_ready          (s_pay_r_ready),
      .s_r_cookie         (s_pay_r_cookie),
      .s_r_data           (s_pay_r_data),
      .s_r_last           (s_pay_r_last),
      .s_r_error          (s_pay_r_error),
      .sum_header_read    (sum_header_read),
      .sum_header_slot    (sum_header_slot),
      .sum_header_data    (sum_header_data),
      .sum_ptr            (sum_ptr),
      .sum_go             (sum_go),
      .sum_base           (sum_base),
      .sum_header_bytes   (sum_header_bytes),
      .sum_payload_bytes  (sum_payload_bytes),
      .sum_align          (sum_align),
      .sum_rd_valid       (sum_rd_valid),
      .sum_rd_addr        (sum_rd_addr),
      .sum_rd_grant       (sum_rd_grant),
      .sum_rd_data        (sum_rd_data),
      .s_sum_valid        (sum_done_valid),
      .s_sum_slot         (sum_done_slot),
      .s_sum_crc          (sum_done_crc),
      .s_sum_udp          (sum_done_udp),
      .send_header_read   (send_header_read),
      .send_header_slot   (send_header_slot),
      .send_header_data   (send_header_data),
      .send_ptr           (send_ptr),
      .send_go            (send_go),
      .send_base          (send_base),
      .send_header_bytes  (send_header_bytes),
      .send_payload_bytes (send_payload_bytes),
      .send_align         (send_align),
      .send_rd_valid      (send_rd_valid),
      .send_rd_addr       (send_rd_addr),
      .send_rd_grant      (send_rd_grant),
      .send_rd_data       (send_rd_data),
      .result_slot        (result_slot),
      .result_crc         (result_crc),
      .result_udp         (result_udp),
      .result_error       (result_error),
      .result_rtx         (result_rtx),
      .result_owner       (result_owner),
      .result_ideal       (result_ideal),
      .s_free_valid       (free_valid),
      .s_free_slot        (free_slot),
      .m_fault_valid      (host_fault_valid),
      .m_fault_ready      (host_fault_ready),
      .m_fault_conn       (host_fault_conn),
      .m_fault_gen        (host_fault_gen),
      .m_fault_seq        (host_fault_seq)
  );

  // CHECKSUM PASS
  vtr_tx_csum #(
      .STAGING_BEATS(STAGING_BEATS),
      .SLOT_W       (SLOT_W)
  ) u_csum (
      .clk               (clk),
      .rst               (rst),
      .slot_ptr          (sum_ptr),
      .slot_go           (sum_go),
      .slot_base         (sum_base),
      .slot_header_bytes (sum_header_bytes),
      .slot_payload_bytes(sum_payload_bytes),
      .slot_align        (sum_align),
      .m_header_read     (sum_header_read),
      .m_header_slot     (sum_header_slot),
      .header_rdata      (sum_header_data),
      .m_rd_valid        (sum_rd_valid),
      .m_rd_addr         (sum_rd_addr),
      .rd_grant          (sum_rd_grant),
      .rd_data           (sum_rd_data),
      .m_sum_valid       (sum_done_valid),
      .m_sum_slot        (sum_done_slot),
      .m_sum_crc         (sum_done_crc),
      .m_sum_udp         (sum_done_udp)
  );

  // ACK FRAMES
  wire         ack_valid;
  wire         ack_ready;
  wire [511:0] ack_data;
  wire [ 63:0] ack_keep;
  wire         ack_last;

  vtr_tx_ack #(
      .CONN_W(CONN_W)
  ) u_ack (
      .clk              (clk),
      .rst              (rst),
      .ready_to_run     (init_done_reg),
      .local_mac        (cfg_local_mac),
      .local_ip4        (cfg_local_ip4),
      .local_ip6        (cfg_local_ip6),
      .udp_port         (cfg_udp_port),
      .s_ackreq_valid   (s_ackreq_valid),
      .s_ackreq_ready   (s_ackreq_ready),
      .s_ackreq_conn    (s_ackreq_conn),
      .s_ackreq_gen     (s_ackreq_gen),
      .s_ackreq_syndrome(s_ackreq_syndrome),
      .s_ackreq_nak_psn (s_ackreq_nak_psn),
      .m_ctx_valid      (m_actx_req_valid),
      .m_ctx_ready      (m_actx_req_ready),
      .m_ctx_op         (m_actx_req_op),
      .m_ctx_rec        (m_actx_req_rec),
      .m_ctx_conn       (m_actx_req_conn),
      .m_ctx_gen        (m_actx_req_gen),
      .m_ctx_data       (m_actx_req_data),
      .s_ctx_valid      (s_actx_rsp_valid),
      .s_ctx_ready      (s_actx_rsp_ready),
      .s_ctx_data       (s_actx_rsp_data),
      .s_ctx_mismatch   (s_actx_rsp_mismatch),
      .m_valid          (ack_valid),
      .m_ready          (ack_ready),
      .m_data           (ack_data),
      .m_keep           (ack_keep),
      .m_last           (ack_last)
  );

  // STOPPED CONNECTIONS
  // Packets of a connection moved to error or destroyed are dropped at the
  // send pass, because their messages may already be flushed.
  wire fault_stop_room;

  vtr_tx_stop #(
      .CONN_COUNT(CONN_COUNT),
      .SLOT_COUNT(SLOT_COUNT)
  ) u_stop (
      .clk           (clk),
      .rst           (rst),
      .init_done     (stop_init_done),
      .s_stop_valid  (s_stop_valid),
      .s_stop_ready  (s_stop_ready),
      .s_stop_conn   (s_stop_conn),
      .s_stop_gen    (s_stop_gen),
      .s_rxstop_valid(s_rxstop_valid),
      .s_rxstop_ready(s_rxstop_ready),
      .s_rxstop_conn (s_rxstop_conn),
      .s_rxstop_gen  (s_rxstop_gen),
      .fault_room    (fault_stop_room),
      .fault_take    (m_fault_valid && m_fault_ready),
      .fault_conn    (m_fault_conn),
      .fault_gen     (m_fault_gen),
      .state_stop    (state_stop),
      .state_conn    (state_stop_conn),
      .state_gen     (state_stop_gen),
      .pkt_accept    (pkt_valid && pkt_ready),
      .pkt_conn      (pkt_conn),
      .pkt_gen       (pkt_gen),
      .check_slot    (result_slot),
      .check_stopped (result_stopped)
  );

  // SEND PASS
  vtr_tx_send #(
      .OWNER_W      (CONN_W + `VTR_GEN_W),
      .STAGING_BEATS(STAGING_BEATS),
      .SLOT_W       (SLOT_W)
  ) u_send (
      .clk               (clk),
      .rst               (rst),
      .slot_ptr          (send_ptr),
      .slot_go           (send_go),
      .slot_base         (send_base),
      .slot_header_bytes (send_header_bytes),
      .slot_payload_bytes(send_payload_bytes),
      .slot_align        (send_align),
      .m_header_read     (send_header_read),
      .m_header_slot     (send_header_slot),
      .header_rdata      (send_header_data),
      .m_rd_valid        (send_rd_valid),
      .m_rd_addr         (send_rd_addr),
      .rd_grant          (send_rd_grant),
      .rd_data           (send_rd_data),
      .result_slot       (result_slot),
      .result_crc        (result_crc),
      .result_udp        (result_udp),
      .result_error      (result_error),
      .result_rtx        (result_rtx),
      .result_owner      (result_owner),
      .result_stopped    (result_stopped),
      .result_ideal      (result_ideal),
      .m_free_valid      (free_valid),
      .m_free_slot       (free_slot),
      .s_ack_valid       (ack_valid),
      .s_ack_ready       (ack_ready),
      .s_ack_data        (ack_data),
      .s_ack_keep        (ack_keep),
      .s_ack_last        (ack_last),
      .m_axis_tx_tvalid  (m_axis_tx_tvalid),
      .m_axis_tx_tready  (m_axis_tx_tready),
      .m_axis_tx_tdata   (m_axis_tx_tdata),
      .m_axis_tx_tkeep   (m_axis_tx_tkeep),
      .m_axis_tx_tlast   (m_axis_tx_tlast),
      .time_now          (time_now),
      .stat_port_valid   (stat_port_valid),
      .stat_port_late    (stat_port_late),
      .stat_retransmit   (stat_retransmit),
      .stat_ack          (stat_ack)
  );

  // FAULTS
  // A host read error goes ahead of an access fault, and a fault offered to
  // the port stays selected until it is taken.
  reg  fault_waiting_reg;
  reg  fault_host_reg;
  wire fault_host;

  assign fault_host = fault_waiting_reg ? fault_host_reg : host_fault_valid;
  assign m_fault_valid = (fault_host ? host_fault_valid : access_fault_valid) && fault_stop_room;
  assign m_fault_conn = fault_host ? host_fault_conn : access_fault_conn;
  assign m_fault_gen = fault_host ? host_fault_gen : access_fault_gen;
  assign m_fault_seq = fault_host ? host_fault_seq : access_fault_seq;
  assign m_fault_status = (fault_host || access_fault_host) ? `VTR_ST_HOST_ERROR :
      `VTR_ST_LOCAL_ACCESS;
  assign host_fault_ready = m_fault_ready && fault_stop_room && fault_host;
  assign access_fault_ready = m_fault_ready && fault_stop_room && !fault_host;

  always @(posedge clk) begin
    if (rst) begin
      fault_waiting_reg <= 1'b0;
    end else begin
      fault_waiting_reg <= m_fault_valid && !m_fault_ready;
    end
    fault_host_reg <= fault_host;
  end

endmodule
