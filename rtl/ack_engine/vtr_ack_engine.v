// ACK and SACK engine: responder updates, ACK requests and sender-side reliability.
`include "vtr_defs.vh"

module vtr_ack_engine #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter TICK_W     = 21,                 // width of the timer's tick count
    parameter PEND_DEPTH = 32,                 // out-of-order message ends and read requests
    parameter ACK_DEPTH  = 32,                 // ordinary ACK requests queued
    parameter NAK_DEPTH  = 8,                  // NAK requests queued
    parameter RNR_DEPTH  = 16,                 // connections in an RNR wait
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire init_done, // context store ready

    input wire [           6:0] cfg_ack_coalesce,
    input wire [`VTR_RTO_W-1:0] cfg_rnr_delay,
    input wire [    TICK_W-1:0] tick_now,

    // create, destroy and move to error of a connection
    input  wire              s_cmd_valid,
    output wire              s_cmd_ready,
    input  wire [CONN_W-1:0] s_cmd_conn,
    output wire              m_cmd_done,

    output wire                      pend_free,
    input  wire                      pend_reserve,
    input  wire                      s_placed_valid,
    output wire                      s_placed_ready,
    input  wire [        CONN_W-1:0] s_placed_conn,
    input  wire [    `VTR_GEN_W-1:0] s_placed_gen,
    input  wire [    `VTR_PSN_W-1:0] s_placed_psn,
    input  wire [    `VTR_OPC_W-1:0] s_placed_opcode,
    input  wire [               7:0] s_placed_flags,
    input  wire [ `VTR_MSG_ID_W-1:0] s_placed_msg_id,
    input  wire [    `VTR_LEN_W-1:0] s_placed_msg_len,
    input  wire                      s_placed_ecn_ce,
    input  wire [               9:0] s_placed_rslot,
    input  wire [    `VTR_PSN_W-1:0] s_placed_snapshot_psn,
    input  wire [ `VTR_BITMAP_W-1:0] s_placed_snapshot_map,
    input  wire                      s_placed_gap_changed,
    input  wire                      s_placed_write_error,
    input  wire                      s_dup_valid,
    output wire                      s_dup_ready,
    input  wire [        CONN_W-1:0] s_dup_conn,
    input  wire [    `VTR_GEN_W-1:0] s_dup_gen,
    output wire                      m_rctx_req_valid,
    input  wire                      m_rctx_req_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_rctx_req_op,
    output wire [`VTR_CTX_REC_W-1:0] m_rctx_req_rec,
    output wire [        CONN_W-1:0] m_rctx_req_conn,
    output wire [    `VTR_GEN_W-1:0] m_rctx_req_gen,
    output wire [             511:0] m_rctx_req_data,
    output wire                      m_rctx_write_valid,
    input  wire                      m_rctx_write_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_rctx_write_op,
    output wire [`VTR_CTX_REC_W-1:0] m_rctx_write_rec,
    output wire [        CONN_W-1:0] m_rctx_write_conn,
    output wire [             511:0] m_rctx_write_data,
    input  wire                      s_rctx_rsp_valid,
    output wire                      s_rctx_rsp_ready,
    input  wire [             511:0] s_rctx_rsp_data,
    input  wire                      s_rctx_rsp_mismatch,
    output wire                      m_rdesc_consume_valid,
    input  wire                      m_rdesc_consume_ready,
    output wire [        CONN_W-1:0] m_rdesc_consume_conn,
    output wire [    `VTR_GEN_W-1:0] m_rdesc_consume_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_rdesc_consume_seq,
    output wire [    `VTR_LEN_W-1:0] m_rdesc_consume_byte_count,
    output wire                      m_rwork_activate_valid,
    input  wire                      m_rwork_activate_ready,
    output wire [        CONN_W-1:0] m_rwork_activate_conn,
    output wire [    `VTR_GEN_W-1:0] m_rwork_activate_gen,
    output wire [               9:0] m_rwork_activate_rslot,
    output wire                      m_rfault_valid,
    input  wire                      m_rfault_ready,
    output wire [        CONN_W-1:0] m_rfault_conn,
    output wire [    `VTR_GEN_W-1:0] m_rfault_gen,
    output wire [     `VTR_ST_W-1:0] m_rfault_status,

    input  wire                      s_ack_in_valid,
    output wire                      s_ack_in_ready,
    input  wire [        CONN_W-1:0] s_ack_in_conn,
    input  wire [    `VTR_GEN_W-1:0] s_ack_in_gen,
    input  wire [    `VTR_PSN_W-1:0] s_ack_in_psn,
    input  wire [    `VTR_SYN_W-1:0] s_ack_in_syndrome,
    input  wire [               7:0] s_ack_in_flags,
    input  wire [    `VTR_PSN_W-1:0] s_ack_in_nak_psn,
    input  wire [    `VTR_PSN_W-1:0] s_ack_in_sack_base,
    input  wire [ `VTR_BITMAP_W-1:0] s_ack_in_sack_map,
    input  wire                      s_expiry_valid,
    output wire                      s_expiry_ready,
    input  wire [        CONN_W-1:0] s_expiry_conn,
    input  wire                      s_expiry_retry_exceeded,
    input  wire                      s_expiry_probe,
    output wire                      m_qctx_req_valid,
    input  wire                      m_qctx_req_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_qctx_req_op,
    output wire [`VTR_CTX_REC_W-1:0] m_qctx_req_rec,
    output wire [        CONN_W-1:0] m_qctx_req_conn,
    output wire [    `VTR_GEN_W-1:0] m_qctx_req_gen,
    output wire [             511:0] m_qctx_req_data,
    output wire                      m_qctx_write_valid,
    input  wire                      m_qctx_write_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_qctx_write_op,
    output wire [`VTR_CTX_REC_W-1:0] m_qctx_write_rec,
    output wire [        CONN_W-1:0] m_qctx_write_conn,
    output wire [             511:0] m_qctx_write_data,
    input  wire                      s_qctx_rsp_valid,
    output wire                      s_qctx_rsp_ready,
    input  wire [             511:0] s_qctx_rsp_data,
    input  wire                      s_qctx_rsp_mismatch,
    output wire                      m_wake_valid,
    input  wire                      m_wake_ready,
    output wire [        CONN_W-1:0] m_wake_conn,
    output wire [   `VTR_WAKE_W-1:0] m_wake_cause,
    output wire                      m_ecn_valid,
    input  wire                      m_ecn_ready,
    output wire [        CONN_W-1:0] m_ecn_conn,
    output wire [    `VTR_GEN_W-1:0] m_ecn_gen,
    input  wire                      builder_arm,
    input  wire [        CONN_W-1:0] builder_arm_conn,
    output wire                      m_arm_valid,
    input  wire                      m_arm_ready,
    output wire [        CONN_W-1:0] m_arm_conn,
    output wire                      m_arm_cancel,
    output wire                      m_arm_reset_backoff,
    output wire                      m_sdesc_retire_valid,
    input  wire                      m_sdesc_retire_ready,
    output wire [        CONN_W-1:0] m_sdesc_retire_conn,
    output wire [    `VTR_GEN_W-1:0] m_sdesc_retire_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_seq,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_count,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_retire_reads,
    output wire                      m_fault_valid,
    input  wire                      m_fault_ready,
    output wire [        CONN_W-1:0] m_fault_conn,
    output wire [    `VTR_GEN_W-1:0] m_fault_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fault_seq,
    output wire [     `VTR_ST_W-1:0] m_fault_status,
    output wire                      m_error_valid,
    input  wire                      m_error_ready,
    output wire [        CONN_W-1:0] m_error_conn,
    output wire [    `VTR_GEN_W-1:0] m_error_gen,
    output wire [     `VTR_ST_W-1:0] m_error_status,
    output wire                      m_rsack_valid,
    input  wire                      m_rsack_ready,
    output wire [        CONN_W-1:0] m_rsack_conn,
    output wire [    `VTR_GEN_W-1:0] m_rsack_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_rsack_seq,
    output wire [ `VTR_BITMAP_W-1:0] m_rsack_map,
    output wire                      stat_nak_rnr,
    output wire                      stat_nak_access,
    output wire                      stat_nak_invalid,
    output wire                      stat_ecn_echo,
    output wire                      stat_timeout,
    output wire                      stat_retry_exceeded,
    output wire [               6:0] stat_holes_marked,

    // NAK requests from admission
    input  wire                  s_nak_valid,
    output wire                  s_nak_ready,
    input  wire [    CONN_W-1:0] s_nak_conn,
    input  wire [`VTR_GEN_W-1:0] s_nak_gen,
    input  wire [`VTR_PSN_W-1:0] s_nak_psn,
    input  wire [`VTR_SYN_W-1:0] s_nak_syndrome,

    // ACK and NAK requests to the packet builder
    output wire                  m_ackreq_valid,
    input  wire                  m_ackreq_ready,
    output wire [    CONN_W-1:0] m_ackreq_conn,
    output wire [`VTR_GEN_W-1:0] m_ackreq_gen,
    output wire [`VTR_SYN_W-1:0] m_ackreq_syndrome,
    output wire [`VTR_PSN_W-1:0] m_ackreq_nak_psn,

    output wire nak_merged
);

  // CONNECTION COMMANDS
  // Every command clears the connection's pending entries, RNR waits and
  // queued NAKs. New events wait while in-flight ones of every connection
  // finish, so the clear never meets an update of the same connection.
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_QUIET = 2'd1;
  localparam [1:0] C_KILL = 2'd2;

  reg  [       1:0] cmd_state_reg;
  reg  [CONN_W-1:0] cmd_conn_reg;
  reg               cmd_done_reg;
  wire              cmd_hold;
  wire              cmd_kill;
  wire              rx_quiet;
  wire              tx_quiet;

  assign s_cmd_ready = (cmd_state_reg == C_IDLE) && init_done && !rst;
  assign cmd_hold = cmd_state_reg != C_IDLE;
  assign cmd_kill = cmd_state_reg == C_KILL;
  assign m_cmd_done = cmd_done_reg;

  always @(posedge clk) begin
    if (s_cmd_valid && s_cmd_ready) begin
      cmd_conn_reg <= s_cmd_conn;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cmd_state_reg <= C_IDLE;
      cmd_done_reg  <= 1'b0;
    end else begin
      cmd_done_reg <= cmd_kill;
      case (cmd_state_reg)
        C_IDLE: begin
          if (s_cmd_valid && s_cmd_ready) begin
            cmd_state_reg <= C_QUIET;
          end
        end
        C_QUIET: begin
          if (rx_quiet && tx_quiet) begin
            cmd_state_reg <= C_KILL;
          end
        end
        default: cmd_state_reg <= C_IDLE;
      endcase
    end
  end

  // ERROR REPORTS
  // Both sides report the connections they move to error, for the register
  // block to set the state and raise the event.
  localparam ERROR_W = CONN_W + `VTR_GEN_W + `VTR_ST_W;
  wire [          1:0] error_valid;
  wire [          1:0] error_ready;
  wire [2*ERROR_W-1:0] error_data;

  vtr_stream_merge #(
      .N    (2),
      .WIDTH(ERROR_W)
  ) u_error_merge (
      .clk    (clk),
      .rst    (rst),
      .s_valid(error_valid),
      .s_ready(error_ready),
      .s_data (error_data),
      .m_valid(m_error_valid),
      .m_ready(m_error_ready),
      .m_data ({m_error_conn, m_error_gen, m_error_status})
  );

  // RECEIVER SIDE
  wire                  ack_valid;
  wire                  ack_room;
  wire [    CONN_W-1:0] ack_conn;
  wire [`VTR_GEN_W-1:0] ack_gen;
  wire                  restart_valid;
  wire                  restart_ready;
  wire [    CONN_W-1:0] restart_conn;
  wire                  rdone_valid;
  wire                  rdone_ready;
  wire [    CONN_W-1:0] rdone_conn;
  wire [`VTR_GEN_W-1:0] rdone_gen;

  vtr_ack_rx #(
      .CONN_COUNT(CONN_COUNT),
      .PEND_DEPTH(PEND_DEPTH)
  ) u_rx (
      .clk                       (clk),
      .rst                       (rst),
      .enable                    (init_done && !rst),
      .cfg_ack_coalesce          (cfg_ack_coalesce),
      .hold                      (cmd_hold),
      .hold_conn                 (cmd_conn_reg),
      .kill                      (cmd_kill),
      .quiet                     (rx_quiet),
      .pend_free                 (pend_free),
      .pend_reserve              (pend_reserve),
      .s_placed_valid            (s_placed_valid),
      .s_placed_ready            (s_placed_ready),
      .s_placed_conn             (s_placed_conn),
      .s_placed_gen              (s_placed_gen),
      .s_placed_psn              (s_placed_psn),
      .s_placed_opcode           (s_placed_opcode),
      .s_placed_flags            (s_placed_flags),
      .s_placed_msg_id           (s_placed_msg_id),
      .s_placed_msg_len          (s_placed_msg_len),
      .s_placed_ecn_ce           (s_placed_ecn_ce),
      .s_placed_rslot            (s_placed_rslot),
      .s_placed_snapshot_psn     (s_placed_snapshot_psn),
      .s_placed_snapshot_map     (s_placed_snapshot_map),
      .s_placed_gap_changed      (s_placed_gap_changed),
      .s_placed_write_error      (s_placed_write_error),
      .s_dup_valid               (s_dup_valid),
      .s_dup_ready               (s_dup_ready),
      .s_dup_conn                (s_dup_conn),
      .s_dup_gen                 (s_dup_gen),
      .m_ctx_req_valid           (m_rctx_req_valid),
      .m_ctx_req_ready           (m_rctx_req_ready),
      .m_ctx_req_op              (m_rctx_req_op),
      .m_ctx_req_rec             (m_rctx_req_rec),
      .m_ctx_req_conn            (m_rctx_req_conn),
      .m_ctx_req_gen             (m_rctx_req_gen),
      .m_ctx_req_data            (m_rctx_req_data),
      .m_ctx_write_valid         (m_rctx_write_valid),
      .m_ctx_write_ready         (m_rctx_write_ready),
      .m_ctx_write_op            (m_rctx_write_op),
      .m_ctx_write_rec           (m_rctx_write_rec),
      .m_ctx_write_conn          (m_rctx_write_conn),
      .m_ctx_write_data          (m_rctx_write_data),
      .s_ctx_rsp_valid           (s_rctx_rsp_valid),
      .s_ctx_rsp_ready           (s_rctx_rsp_ready),
      .s_ctx_rsp_data            (s_rctx_rsp_data),
      .s_ctx_rsp_mismatch        (s_rctx_rsp_mismatch),
      .m_ack_valid               (ack_valid),
      .m_ack_space               (ack_room),
      .m_ack_conn                (ack_conn),
      .m_ack_gen                 (ack_gen),
      .m_rdesc_consume_valid     (m_rdesc_consume_valid),
      .m_rdesc_consume_ready     (m_rdesc_consume_ready),
      .m_rdesc_consume_conn      (m_rdesc_consume_conn),
      .m_rdesc_consume_gen       (m_rdesc_consume_gen),
      .m_rdesc_consume_seq       (m_rdesc_consume_seq),
      .m_rdesc_consume_byte_count(m_rdesc_consume_byte_count),
      .m_rwork_activate_valid    (m_rwork_activate_valid),
      .m_rwork_activate_ready    (m_rwork_activate_ready),
      .m_rwork_activate_conn     (m_rwork_activate_conn),
      .m_rwork_activate_gen      (m_rwork_activate_gen),
      .m_rwork_activate_rslot    (m_rwork_activate_rslot),
      .m_restart_valid           (restart_valid),
      .m_restart_ready           (restart_ready),
      .m_restart_conn            (restart_conn),
      .m_rdone_valid             (rdone_valid),
      .m_rdone_ready             (rdone_ready),
      .m_rdone_conn              (rdone_conn),
      .m_rdone_gen               (rdone_gen),
      .m_rfault_valid            (m_rfault_valid),
      .m_rfault_ready            (m_rfault_ready),
      .m_rfault_conn             (m_rfault_conn),
      .m_rfault_gen              (m_rfault_gen),
      .m_rfault_status           (m_rfault_status),
      .m_error_valid             (error_valid[0]),
      .m_error_ready             (error_ready[0]),
      .m_error_conn              (error_data[ERROR_W-1-:CONN_W]),
      .m_error_gen               (error_data[`VTR_ST_W+:`VTR_GEN_W]),
      .m_error_status            (error_data[`VTR_ST_W-1:0])
  );

  // SENDER SIDE
  vtr_ack_tx #(
      .CONN_COUNT(CONN_COUNT),
      .TICK_W    (TICK_W),
      .RNR_DEPTH (RNR_DEPTH)
  ) u_tx (
      .clk                    (clk),
      .rst                    (rst),
      .enable                 (init_done && !rst),
      .cfg_rnr_delay          (cfg_rnr_delay),
      .tick_now               (tick_now),
      .hold                   (cmd_hold),
      .hold_conn              (cmd_conn_reg),
      .kill                   (cmd_kill),
      .quiet                  (tx_quiet),
      .s_ack_in_valid         (s_ack_in_valid),
      .s_ack_in_ready         (s_ack_in_ready),
      .s_ack_in_conn          (s_ack_in_conn),
      .s_ack_in_gen           (s_ack_in_gen),
      .s_ack_in_psn           (s_ack_in_psn),
      .s_ack_in_syndrome      (s_ack_in_syndrome),
      .s_ack_in_flags         (s_ack_in_flags),
      .s_ack_in_nak_psn       (s_ack_in_nak_psn),
      .s_ack_in_sack_base     (s_ack_in_sack_base),
      .s_ack_in_sack_map      (s_ack_in_sack_map),
      .s_expiry_valid         (s_expiry_valid),
      .s_expiry_ready         (s_expiry_ready),
      .s_expiry_conn          (s_expiry_conn),
      .s_expiry_retry_exceeded(s_expiry_retry_exceeded),
      .s_expiry_probe         (s_expiry_probe),
      .s_restart_valid        (restart_valid),
      .s_restart_ready        (restart_ready),
      .s_restart_conn         (restart_conn),
      .s_rdone_valid          (rdone_valid),
      .s_rdone_ready          (rdone_ready),
      .s_rdone_conn           (rdone_conn),
      .s_rdone_gen            (rdone_gen),
      .m_ctx_req_valid        (m_qctx_req_valid),
      .m_ctx_req_ready        (m_qctx_req_ready),
      .m_ctx_req_op           (m_qctx_req_op),
      .m_ctx_req_rec          (m_qctx_req_rec),
      .m_ctx_req_conn         (m_qctx_req_conn),
      .m_ctx_req_gen          (m_qctx_req_gen),
      .m_ctx_req_data         (m_qctx_req_data),
      .m_ctx_write_valid      (m_qctx_write_valid),
      .m_ctx_write_ready      (m_qctx_write_ready),
      .m_ctx_write_op         (m_qctx_write_op),
      .m_ctx_write_rec        (m_qctx_write_rec),
      .m_ctx_write_conn       (m_qctx_write_conn),
      .m_ctx_write_data       (m_qctx_write_data),
      .s_ctx_rsp_valid        (s_qctx_rsp_valid),
      .s_ctx_rsp_ready        (s_qctx_rsp_ready),
      .s_ctx_rsp_data         (s_qctx_rsp_data),
      .s_ctx_rsp_mismatch     (s_qctx_rsp_mismatch),
      .m_wake_valid           (m_wake_valid),
      .m_wake_ready           (m_wake_ready),
      .m_wake_conn            (m_wake_conn),
      .m_wake_cause           (m_wake_cause),
      .m_ecn_valid            (m_ecn_valid),
      .m_ecn_ready            (m_ecn_ready),
      .m_ecn_conn             (m_ecn_conn),
      .m_ecn_gen              (m_ecn_gen),
      .builder_arm            (builder_arm),
      .builder_arm_conn       (builder_arm_conn),
      .m_arm_valid            (m_arm_valid),
      .m_arm_ready            (m_arm_ready),
      .m_arm_conn             (m_arm_conn),
      .m_arm_cancel           (m_arm_cancel),
      .m_arm_reset_backoff    (m_arm_reset_backoff),
      .m_sdesc_retire_valid   (m_sdesc_retire_valid),
      .m_sdesc_retire_ready   (m_sdesc_retire_ready),
      .m_sdesc_retire_conn    (m_sdesc_retire_conn),
      .m_sdesc_retire_gen     (m_sdesc_retire_gen),
      .m_sdesc_retire_seq     (m_sdesc_retire_seq),
      .m_sdesc_retire_count   (m_sdesc_retire_count),
      .m_sdesc_retire_reads   (m_sdesc_retire_reads),
      .m_fault_valid          (m_fault_valid),
      .m_fault_ready          (m_fault_ready),
      .m_fault_conn           (m_fault_conn),
      .m_fault_gen            (m_fault_gen),
      .m_fault_seq            (m_fault_seq),
      .m_fault_status         (m_fault_status),
      .m_error_valid          (error_valid[1]),
      .m_error_ready          (error_ready[1]),
      .m_error_conn           (error_data[2*ERROR_W-1-:CONN_W]),
      .m_error_gen            (error_data[ERROR_W+`VTR_ST_W+:`VTR_GEN_W]),
      .m_error_status         (error_data[ERROR_W+:`VTR_ST_W]),
      .m_rsack_valid          (m_rsack_valid),
      .m_rsack_ready          (m_rsack_ready),
      .m_rsack_conn           (m_rsack_conn),
      .m_rsack_gen            (m_rsack_gen),
      .m_rsack_seq            (m_rsack_seq),
      .m_rsack_map            (m_rsack_map),
      .stat_nak_rnr           (stat_nak_rnr),
      .stat_nak_access        (stat_nak_access),
      .stat_nak_invalid       (stat_nak_invalid),
      .stat_ecn_echo          (stat_ecn_echo),
      .stat_timeout           (stat_timeout),
      .stat_retry_exceeded    (stat_retry_exceeded),
      .stat_holes_marked      (stat_holes_marked)
  );

  // REQUEST QUEUE
  vtr_ack_queue #(
      .CONN_COUNT(CONN_COUNT),
      .ACK_DEPTH (ACK_DEPTH),
      .NAK_DEPTH (NAK_DEPTH)
  ) u_queue (
      .clk              (clk),
      .rst              (rst),
      .enable           (init_done && !rst),
      .kill             (cmd_kill),
      .kill_conn        (cmd_conn_reg),
      .s_ack_valid      (ack_valid),
      .s_ack_ready      (),
      .s_ack_room       (ack_room),
      .s_ack_conn       (ack_conn),
      .s_ack_gen        (ack_gen),
      .s_nak_valid      (s_nak_valid),
      .s_nak_ready      (s_nak_ready),
      .s_nak_conn       (s_nak_conn),
      .s_nak_gen        (s_nak_gen),
      .s_nak_psn        (s_nak_psn),
      .s_nak_syndrome   (s_nak_syndrome),
      .m_ackreq_valid   (m_ackreq_valid),
      .m_ackreq_ready   (m_ackreq_ready),
      .m_ackreq_conn    (m_ackreq_conn),
      .m_ackreq_gen     (m_ackreq_gen),
      .m_ackreq_syndrome(m_ackreq_syndrome),
      .m_ackreq_nak_psn (m_ackreq_nak_psn),
      .nak_merged       (nak_merged)
  );

endmodule
