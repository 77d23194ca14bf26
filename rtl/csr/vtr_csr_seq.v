// Command sequencer: argument checks, then unit operations one at a time.
`include "vtr_defs.vh"

module vtr_csr_seq #(
    parameter CONN_COUNT  = `VTR_CONN_MAX,
    parameter READ_TAGS   = `VTR_TAG_MAX,
    parameter ERROR_PORTS = 4,
    parameter CONN_W      = $clog2(CONN_COUNT)  // derived
) (
    input  wire clk,
    input  wire rst,
    input  wire units_init_done,
    output wire init_done,

    // MAILBOX
    input  wire                     s_start_valid,   // opcode accepted while idle
    input  wire [              7:0] s_start_opcode,
    input  wire                     s_init_refused,  // opcode written during the sweep
    input  wire [        24*32-1:0] args,
    output wire                     cmd_busy,
    output wire [              7:0] cmd_opcode,
    output wire [              7:0] cmd_error,
    output wire [         8*32-1:0] cmd_results,
    output wire [`VTR_CQ_COUNT-1:0] cq_table,

    // EVENTS
    output wire        m_event_valid,  // connection entered error
    output wire [31:0] m_event_data,

    // CONNECTION ERROR REPORTS
    input  wire [           ERROR_PORTS-1:0] s_error_valid,
    output wire [           ERROR_PORTS-1:0] s_error_ready,
    input  wire [    ERROR_PORTS*CONN_W-1:0] s_error_conn,
    input  wire [ERROR_PORTS*`VTR_GEN_W-1:0] s_error_gen,
    input  wire [ ERROR_PORTS*`VTR_ST_W-1:0] s_error_status,
    output wire [           ERROR_PORTS-1:0] m_error_done,    // report served or dropped

    // CONTEXT STORE
    output wire                      m_ctx_req_valid,
    input  wire                      m_ctx_req_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_req_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_req_rec,
    output wire [        CONN_W-1:0] m_ctx_req_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_req_gen,
    output wire [    `VTR_CFG_W-1:0] m_ctx_req_data,
    input  wire                      s_ctx_rsp_valid,
    output wire                      s_ctx_rsp_ready,
    input  wire [    `VTR_CFG_W-1:0] s_ctx_rsp_data,
    input  wire                      s_ctx_rsp_mismatch,

    // HASH TABLE
    output wire                       m_hash_cmd_valid,
    input  wire                       m_hash_cmd_ready,
    output wire [                1:0] m_hash_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_hash_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_hash_cmd_gen,
    output wire [`VTR_CONN_NUM_W-1:0] m_hash_cmd_data,
    input  wire                       s_hash_cmd_done_valid,
    input  wire [                1:0] s_hash_cmd_done_status,

    // GAP TRACKER, TIMERS, PACER, CC
    output wire                   m_gap_cmd_valid,
    input  wire                   m_gap_cmd_ready,
    output wire                   m_gap_cmd_destroy,
    output wire [     CONN_W-1:0] m_gap_cmd_conn,
    output wire [ `VTR_PSN_W-1:0] m_gap_cmd_psn,
    output wire [ `VTR_GEN_W-1:0] m_gap_cmd_gen,
    output wire                   m_timer_setup_valid,
    input  wire                   m_timer_setup_ready,
    output wire [     CONN_W-1:0] m_timer_setup_conn,
    output wire                   m_timer_setup_destroy,
    output wire                   m_timer_setup_modify,
    output wire [ `VTR_RTO_W-1:0] m_timer_setup_rto,
    output wire                   m_gap_query_valid,
    input  wire                   m_gap_query_ready,
    output wire [     CONN_W-1:0] m_gap_query_conn,
    input  wire                   s_gap_query_valid,
    input  wire [ `VTR_PSN_W-1:0] s_gap_query_expected,
    output wire                   m_timer_query_valid,
    input  wire                   m_timer_query_ready,
    output wire [     CONN_W-1:0] m_timer_query_conn,
    input  wire                   s_timer_query_valid,
    input  wire [ `VTR_RTO_W-1:0] s_timer_query_rto,
    output wire                   m_wq_query_valid,
    input  wire                   m_wq_query_ready,
    output wire [     CONN_W-1:0] m_wq_query_conn,
    input  wire                   s_wq_query_valid,
    output wire                   s_wq_query_ready,
    input  wire [           15:0] s_wq_query_sq_done,
    input  wire [           15:0] s_wq_query_rq_done,
    output wire                   m_pacer_clear_valid,
    input  wire                   m_pacer_clear_ready,
    output wire [     CONN_W-1:0] m_pacer_clear_conn,
    output wire                   m_pacer_rate_valid,
    input  wire                   m_pacer_rate_ready,
    output wire [     CONN_W-1:0] m_pacer_rate_conn,
    output wire [`VTR_RATE_W-1:0] m_pacer_rate_peak,
    output wire [`VTR_RATE_W-1:0] m_pacer_rate_average,
    output wire [           31:0] m_pacer_rate_burst,
    output wire                   m_cc_rate_valid,
    input  wire                   m_cc_rate_ready,
    output wire [     CONN_W-1:0] m_cc_rate_conn,
    output wire [`VTR_RATE_W-1:0] m_cc_rate_peak,
    output wire [ `VTR_GEN_W-1:0] m_cc_rate_gen,

    // HOST PORT
    input wire [READ_TAGS-1:0] tag_busy,

    // GENERIC UNIT PORTS
    output wire                       m_placement_cmd_valid,
    input  wire                       m_placement_cmd_ready,
    output wire [                1:0] m_placement_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_placement_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_placement_cmd_gen,
    output wire [              247:0] m_placement_cmd_data,
    input  wire                       s_placement_cmd_done_valid,
    input  wire [                3:0] s_placement_cmd_done_status,
    output wire                       m_wq_cmd_valid,
    input  wire                       m_wq_cmd_ready,
    output wire [                1:0] m_wq_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_wq_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_wq_cmd_gen,
    output wire [              155:0] m_wq_cmd_data,
    input  wire                       s_wq_cmd_done_valid,
    input  wire [                3:0] s_wq_cmd_done_status,
    output wire                       m_completion_cmd_valid,
    input  wire                       m_completion_cmd_ready,
    output wire [                1:0] m_completion_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_completion_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_completion_cmd_gen,
    output wire [              127:0] m_completion_cmd_data,         // argument words 0 to 3
    input  wire                       s_completion_cmd_done_valid,
    input  wire [                7:0] s_completion_cmd_done_status,
    output wire                       m_ack_cmd_valid,
    input  wire                       m_ack_cmd_ready,
    output wire [                1:0] m_ack_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_ack_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_ack_cmd_gen,
    output wire [               23:0] m_ack_cmd_data,
    input  wire                       s_ack_cmd_done_valid
);

  // ==========================================================================
  // CONSTANTS
  // ==========================================================================

  localparam REGIONS = `VTR_REGION_COUNT;
  localparam CQS = `VTR_CQ_COUNT;
  localparam REF_W = 14;  // a connection may name one CQ twice
  localparam ERR_PORT_W = (ERROR_PORTS > 1) ? $clog2(ERROR_PORTS) : 1;
  localparam PICK_PORTS = 1 << ERR_PORT_W;  // every pick value names a port

  localparam STEP_W = 6;

  localparam [3:0] ERR_OK = 4'd0;
  localparam [3:0] ERR_BAD_ARGUMENT = 4'd1;
  localparam [3:0] ERR_IN_USE = 4'd2;
  localparam [3:0] ERR_NOT_FOUND = 4'd3;
  localparam [3:0] ERR_HASH_FULL = 4'd4;
  localparam [3:0] ERR_INITIALIZING = 4'd5;
  localparam [3:0] ERR_REGION_BUSY = 4'd6;

  `include "vtr_csr_steps.vh"

  // ==========================================================================
  // STATE
  // ==========================================================================

  reg  [     STEP_W-1:0] step_reg;
  reg                    sent_reg;  // operation of this step accepted, waiting for done
  reg  [            2:0] phase_reg;  // reference count sub-steps
  reg                    pending_reg;  // opcode accepted, not yet started
  reg                    busy_reg;
  reg  [            7:0] opcode_reg;
  reg  [            3:0] error_reg;
  reg  [           31:0] result_reg                                                     [0:7];
  reg                    bad_reg;
  reg                    region_carry_reg;
  reg                    region_low_zero_reg;
  reg                    region_shape_bad_reg;
  reg  [ `VTR_CFG_W-1:0] cfg_reg;
  reg  [ `VTR_REQ_W-1:0] req_reg;
  reg  [ `VTR_GEN_W-1:0] gen_reg;  // generation of the operations
  reg  [  READ_TAGS-1:0] tag_wait_reg;
  reg  [    REGIONS-1:0] region_table_reg;
  reg  [        CQS-1:0] cq_table_reg;
  reg                    event_valid_reg;
  reg  [           31:0] event_data_reg;

  // Error report being served
  reg                    report_reg;
  reg  [ ERR_PORT_W-1:0] report_port_reg;
  reg  [ERROR_PORTS-1:0] report_done_reg;
  reg  [     CONN_W-1:0] report_conn_reg;
  reg  [  `VTR_ST_W-1:0] report_status_reg;


  wire [  `VTR_CS_W-1:0] cfg_state = cfg_reg[`VTR_CFG_STATE];
  wire [ `VTR_GEN_W-1:0] cfg_gen = cfg_reg[`VTR_CFG_GEN];

  // CQ reference counts and their initialization sweep
  wire [      REF_W-1:0] ref_rdata;
  wire                   sweep_done;

  assign init_done = sweep_done && units_init_done;

  // ==========================================================================
  // ERROR REPORT SELECTION
  // ==========================================================================

  reg     [ERR_PORT_W-1:0] report_pick;
  reg                      report_any;
  integer                  port;

  always @(*) begin
    report_pick = {ERR_PORT_W{1'b0}};
    report_any  = 1'b0;
    for (port = ERROR_PORTS - 1; port >= 0; port = port - 1) begin
      if (s_error_valid[port]) begin
        report_pick = port[ERR_PORT_W-1:0];
        report_any  = 1'b1;
      end
    end
  end

  // The report's source learns when the connection state is written, so a
  // flush that it starts afterwards cannot complete ahead of the error state.
  reg     [ERROR_PORTS-1:0] report_port_onehot;
  integer                   onehot_port;
  always @(*) begin
    for (onehot_port = 0; onehot_port < ERROR_PORTS; onehot_port = onehot_port + 1) begin
      report_port_onehot[onehot_port] = (report_port_reg == onehot_port[ERR_PORT_W-1:0]);
    end
  end

  // Report fields padded to PICK_PORTS entries. A pick always names a valid
  // port, and the padding only keeps the indexed reads inside their vectors.
  wire [    PICK_PORTS*CONN_W-1:0] pick_conn;
  wire [PICK_PORTS*`VTR_GEN_W-1:0] pick_gen;
  wire [ PICK_PORTS*`VTR_ST_W-1:0] pick_status;

  generate
    if (PICK_PORTS > ERROR_PORTS) begin : g_pick_pad
      assign pick_conn = {{((PICK_PORTS - ERROR_PORTS) * CONN_W) {1'b0}}, s_error_conn};
      assign pick_gen = {{((PICK_PORTS - ERROR_PORTS) * `VTR_GEN_W) {1'b0}}, s_error_gen};
      assign pick_status = {{((PICK_PORTS - ERROR_PORTS) * `VTR_ST_W) {1'b0}}, s_error_status};
    end else begin : g_pick_full
      assign pick_conn   = s_error_conn;
      assign pick_gen    = s_error_gen;
      assign pick_status = s_error_status;
    end
  endgenerate

  wire take_report = (step_reg == S_IDLE) && init_done && report_any && !pending_reg;
  wire take_command = (step_reg == S_IDLE) && init_done && pending_reg;

  genvar error_port;
  generate
    for (error_port = 0; error_port < ERROR_PORTS; error_port = error_port + 1) begin : g_ready
      localparam [ERR_PORT_W-1:0] PORT_ID = error_port;
      assign s_error_ready[error_port] = take_report && (report_pick == PORT_ID);
    end
  endgenerate

  // ==========================================================================
  // PORT HANDSHAKES
  // ==========================================================================

  wire step_ctx_req = (step_reg == S_CFG_SNAP) || (step_reg == S_C_CFG) ||
      (step_reg == S_C_REQ_LOCK) || (step_reg == S_C_REQ_WB) || (step_reg == S_C_RSP_LOCK) ||
      (step_reg == S_C_RSP_WB) || (step_reg == S_M_CFG) || (step_reg == S_D_CFG) ||
      (step_reg == S_D_FREE) || (step_reg == S_Q_REQ) || (step_reg == S_Q_RSP) ||
      (step_reg == S_E_SNAP) || (step_reg == S_E_WB);
  wire step_ctx_answer = (step_reg == S_CFG_SNAP) || (step_reg == S_C_REQ_LOCK) ||
      (step_reg == S_C_RSP_LOCK) || (step_reg == S_Q_REQ) || (step_reg == S_Q_RSP) ||
      (step_reg == S_E_SNAP);
  wire step_hash = (step_reg == S_HASH_QUERY) || (step_reg == S_C_HASH) || (step_reg == S_D_HASH);
  wire step_gap = (step_reg == S_C_GAP) || (step_reg == S_D_GAP);
  wire step_timer = (step_reg == S_C_TIMER) || (step_reg == S_M_TIMER) || (step_reg == S_D_TIMER);
  wire step_pclr = (step_reg == S_C_PCLR) || (step_reg == S_D_PCLR);
  wire step_prate = (step_reg == S_C_PRATE) || (step_reg == S_M_PRATE);
  wire step_cc = (step_reg == S_C_CC) || (step_reg == S_M_CC);
  wire step_wq = (step_reg == S_C_WQ) || (step_reg == S_M_WQ) || (step_reg == S_D_WQ);
  wire step_plc = (step_reg == S_C_PLC) || (step_reg == S_PLC_OP);
  wire step_cmp = (step_reg == S_CMP_OP);
  wire step_ack = (step_reg == S_C_ACK) || (step_reg == S_M_ACK) || (step_reg == S_D_ACK);

  assign m_ctx_req_valid = step_ctx_req && !sent_reg;
  assign s_ctx_rsp_ready = step_ctx_answer && sent_reg;
  assign m_hash_cmd_valid = step_hash && !sent_reg;
  assign m_gap_cmd_valid = step_gap;
  assign m_timer_setup_valid = step_timer;
  assign m_pacer_clear_valid = step_pclr;
  assign m_pacer_rate_valid = step_prate;
  assign m_cc_rate_valid = step_cc;
  assign m_wq_cmd_valid = step_wq && !sent_reg;
  assign m_placement_cmd_valid = step_plc && !sent_reg;
  assign m_completion_cmd_valid = step_cmp && !sent_reg;
  assign m_ack_cmd_valid = step_ack && !sent_reg;
  assign m_gap_query_valid = (step_reg == S_Q_GAP) && !sent_reg;
  assign m_timer_query_valid = (step_reg == S_Q_TIMER) && !sent_reg;
  assign m_wq_query_valid = (step_reg == S_Q_WQ) && !sent_reg;
  assign s_wq_query_ready = (step_reg == S_Q_WQ) && sent_reg;

  wire ctx_fire = m_ctx_req_valid && m_ctx_req_ready;
  wire ctx_answer = s_ctx_rsp_valid && s_ctx_rsp_ready;
  wire hash_fire = m_hash_cmd_valid && m_hash_cmd_ready;
  wire wq_fire = m_wq_cmd_valid && m_wq_cmd_ready;
  wire plc_fire = m_placement_cmd_valid && m_placement_cmd_ready;
  wire cmp_fire = m_completion_cmd_valid && m_completion_cmd_ready;
  wire ack_fire = m_ack_cmd_valid && m_ack_cmd_ready;
  wire gap_query_fire = m_gap_query_valid && m_gap_query_ready;
  wire timer_query_fire = m_timer_query_valid && m_timer_query_ready;
  wire wq_query_fire = m_wq_query_valid && m_wq_query_ready;
  wire wq_query_answer = s_wq_query_valid && s_wq_query_ready;

  // A step with a done port ends on done; a done in the cycle of the
  // handshake is taken too.
  wire hash_done = (sent_reg || hash_fire) && s_hash_cmd_done_valid;
  wire wq_done = (sent_reg || wq_fire) && s_wq_cmd_done_valid;
  wire plc_done = (sent_reg || plc_fire) && s_placement_cmd_done_valid;
  wire cmp_done = (sent_reg || cmp_fire) && s_completion_cmd_done_valid;
  wire ack_done = (sent_reg || ack_fire) && s_ack_cmd_done_valid;


  // ==========================================================================
  // ARGUMENTS AND PAYLOADS
  // ==========================================================================

  wire [`VTR_CONN_IDX_W-1:0] conn_index;
  wire [3:0] modify_mask;
  wire [`VTR_CQ_W-1:0] conn_send_cq;
  wire [`VTR_CQ_W-1:0] conn_recv_cq;
  wire [`VTR_REGION_W-1:0] region_index;
  wire [`VTR_CQ_W-1:0] cq_index;
  wire index_bad;
  wire create_bad;
  wire modify_bad;
  wire cq_bad;
  wire vector_bad;
  wire region_shape_bad;
  wire [32:0] region_low_sum;
  wire [31:0] region_base_high;
  wire [31:0] region_length_high;

  vtr_csr_payload #(
      .CONN_COUNT(CONN_COUNT),
      .STEP_W    (STEP_W)
  ) u_payload (
      .args(args),
      .step_reg(step_reg),
      .opcode_reg(opcode_reg),
      .cfg_reg(cfg_reg),
      .gen_reg(gen_reg),
      .report_reg(report_reg),
      .report_conn_reg(report_conn_reg),
      .report_status_reg(report_status_reg),
      .conn_index(conn_index),
      .modify_mask(modify_mask),
      .conn_send_cq(conn_send_cq),
      .conn_recv_cq(conn_recv_cq),
      .region_index(region_index),
      .cq_index(cq_index),
      .index_bad(index_bad),
      .create_bad(create_bad),
      .modify_bad(modify_bad),
      .cq_bad(cq_bad),
      .vector_bad(vector_bad),
      .region_shape_bad(region_shape_bad),
      .region_low_sum(region_low_sum),
      .region_base_high(region_base_high),
      .region_length_high(region_length_high),
      .m_ctx_req_op(m_ctx_req_op),
      .m_ctx_req_rec(m_ctx_req_rec),
      .m_ctx_req_conn(m_ctx_req_conn),
      .m_ctx_req_gen(m_ctx_req_gen),
      .m_ctx_req_data(m_ctx_req_data),
      .m_hash_cmd_op(m_hash_cmd_op),
      .m_hash_cmd_index(m_hash_cmd_index),
      .m_hash_cmd_gen(m_hash_cmd_gen),
      .m_hash_cmd_data(m_hash_cmd_data),
      .m_gap_cmd_destroy(m_gap_cmd_destroy),
      .m_gap_cmd_conn(m_gap_cmd_conn),
      .m_gap_cmd_psn(m_gap_cmd_psn),
      .m_gap_cmd_gen(m_gap_cmd_gen),
      .m_timer_setup_conn(m_timer_setup_conn),
      .m_timer_setup_destroy(m_timer_setup_destroy),
      .m_timer_setup_modify(m_timer_setup_modify),
      .m_timer_setup_rto(m_timer_setup_rto),
      .m_gap_query_conn(m_gap_query_conn),
      .m_timer_query_conn(m_timer_query_conn),
      .m_wq_query_conn(m_wq_query_conn),
      .m_pacer_clear_conn(m_pacer_clear_conn),
      .m_pacer_rate_conn(m_pacer_rate_conn),
      .m_pacer_rate_peak(m_pacer_rate_peak),
      .m_pacer_rate_average(m_pacer_rate_average),
      .m_pacer_rate_burst(m_pacer_rate_burst),
      .m_cc_rate_conn(m_cc_rate_conn),
      .m_cc_rate_peak(m_cc_rate_peak),
      .m_cc_rate_gen(m_cc_rate_gen),
      .m_placement_cmd_op(m_placement_cmd_op),
      .m_placement_cmd_index(m_placement_cmd_index),
      .m_placement_cmd_gen(m_placement_cmd_gen),
      .m_placement_cmd_data(m_placement_cmd_data),
      .m_wq_cmd_op(m_wq_cmd_op),
      .m_wq_cmd_index(m_wq_cmd_index),
      .m_wq_cmd_gen(m_wq_cmd_gen),
      .m_wq_cmd_data(m_wq_cmd_data),
      .m_completion_cmd_op(m_completion_cmd_op),
      .m_completion_cmd_index(m_completion_cmd_index),
      .m_completion_cmd_gen(m_completion_cmd_gen),
      .m_completion_cmd_data(m_completion_cmd_data),
      .m_ack_cmd_op(m_ack_cmd_op),
      .m_ack_cmd_index(m_ack_cmd_index),
      .m_ack_cmd_gen(m_ack_cmd_gen),
      .m_ack_cmd_data(m_ack_cmd_data)
  );

  // ==========================================================================
  // CQ REFERENCE COUNTS
  // ==========================================================================

  vtr_csr_refs #(
      .REF_W(REF_W)
  ) u_refs (
      .clk        (clk),
      .rst        (rst),
      .sweep_done (sweep_done),
      .count_up   (step_reg == S_C_REF),
      .count_down (step_reg == S_D_REF),
      .phase      (phase_reg),
      .new_send_cq(conn_send_cq),
      .new_recv_cq(conn_recv_cq),
      .old_send_cq(cfg_reg[`VTR_CFG_SEND_CQ]),
      .old_recv_cq(cfg_reg[`VTR_CFG_RECV_CQ]),
      .probe      ((step_reg == S_DECIDE) && (opcode_reg == OP_CQ_DESTROY)),
      .probe_cq   (cq_index),
      .count      (ref_rdata)
  );

  // ==========================================================================
  // SEQUENCER
  // ==========================================================================

  wire cfg_free = (cfg_state == `VTR_CS_FREE);
  wire conn_command = (opcode_reg == OP_CONN_CREATE) || (opcode_reg == OP_CONN_MODIFY) ||
      (opcode_reg == OP_CONN_DESTROY) || (opcode_reg == OP_CONN_QUERY);
  wire cqs_missing = !cq_table_reg[conn_send_cq] || !cq_table_reg[conn_recv_cq];
  wire error_to_ready = modify_mask[3] && (cfg_state == `VTR_CS_READY);
  wire [32:0] region_high_sum = {1'b0, region_base_high} + {1'b0, region_length_high} +
      {32'd0, region_carry_reg};
  wire region_end_bad = region_high_sum[32] &&
      ((region_high_sum[31:0] != 32'd0) || !region_low_zero_reg);

  // Steps after the rate steps of a modify
  function [STEP_W-1:0] modify_after_rates;
    input [1:0] mask;  // mode and RTO bits
    input to_error;
    begin
      if (mask[0] || mask[1] || to_error) begin
        modify_after_rates = S_M_CFG;
      end else begin
        modify_after_rates = S_FINISH;
      end
    end
  endfunction

  function [STEP_W-1:0] modify_after_cfg;
    input rto;
    input to_error;
    begin
      if (rto) begin
        modify_after_cfg = S_M_TIMER;
      end else if (to_error) begin
        modify_after_cfg = S_M_WQ;
      end else begin
        modify_after_cfg = S_FINISH;
      end
    end
  endfunction

  integer result_index;

  always @(posedge clk) begin
    if (rst) begin
      step_reg         <= S_IDLE;
      sent_reg         <= 1'b0;
      phase_reg        <= 3'd0;
      pending_reg      <= 1'b0;
      busy_reg         <= 1'b0;
      opcode_reg       <= 8'd0;
      error_reg        <= ERR_OK;
      report_reg       <= 1'b0;
      region_table_reg <= {REGIONS{1'b0}};
      cq_table_reg     <= {CQS{1'b0}};
      event_valid_reg  <= 1'b0;
      report_done_reg  <= {ERROR_PORTS{1'b0}};
      for (result_index = 0; result_index < 8; result_index = result_index + 1) begin
        result_reg[result_index] <= 32'd0;
      end
    end else begin
      event_valid_reg <= 1'b0;
      report_done_reg <= {ERROR_PORTS{1'b0}};

      if (s_start_valid) begin
        pending_reg <= 1'b1;
        busy_reg    <= 1'b1;
        opcode_reg  <= s_start_opcode;
        error_reg   <= ERR_OK;
        for (result_index = 0; result_index < 8; result_index = result_index + 1) begin
          result_reg[result_index] <= 32'd0;
        end
      end else if (s_init_refused) begin
        opcode_reg <= s_start_opcode;
        error_reg  <= ERR_INITIALIZING;
      end

      // Operations with a done port
      if (ctx_fire || hash_fire || wq_fire || plc_fire || cmp_fire || ack_fire || gap_query_fire ||
          timer_query_fire || wq_query_fire) begin
        sent_reg <= 1'b1;
      end

      case (step_reg)
        S_IDLE: begin
          if (take_report) begin
            report_reg        <= 1'b1;
            report_port_reg   <= report_pick;
            report_conn_reg   <= pick_conn[report_pick*CONN_W+:CONN_W];
            gen_reg           <= pick_gen[report_pick*`VTR_GEN_W+:`VTR_GEN_W];
            report_status_reg <= pick_status[report_pick*`VTR_ST_W+:`VTR_ST_W];
            step_reg          <= S_E_SNAP;
          end else if (take_command) begin
            pending_reg <= 1'b0;
            report_reg  <= 1'b0;
            step_reg    <= S_CHECK;
          end
        end

        S_CHECK: begin
          region_carry_reg     <= region_low_sum[32];
          region_low_zero_reg  <= (region_low_sum[31:0] == 32'd0);
          region_shape_bad_reg <= region_shape_bad;
          case (opcode_reg)
            OP_CONN_CREATE:                                          bad_reg <= create_bad;
            OP_CONN_MODIFY:                                          bad_reg <= modify_bad;
            OP_CQ_CREATE:                                            bad_reg <= cq_bad;
            OP_VECTOR_SET:                                           bad_reg <= vector_bad;
            OP_CONN_DESTROY, OP_CONN_QUERY:                          bad_reg <= index_bad;
            OP_REGION_REGISTER, OP_REGION_DEREGISTER, OP_CQ_DESTROY: bad_reg <= 1'b0;
            default:                                                 bad_reg <= 1'b1;
          endcase
          step_reg <= S_DECIDE;
        end

        S_DECIDE: begin
          if (conn_command) begin
            if (index_bad || (bad_reg && (opcode_reg == OP_CONN_CREATE))) begin
              error_reg <= ERR_BAD_ARGUMENT;
              step_reg  <= S_FINISH;
            end else begin
              step_reg <= S_CFG_SNAP;
            end
          end else begin
            case (opcode_reg)
              OP_REGION_REGISTER: begin
                if (region_shape_bad_reg || region_end_bad) begin
                  error_reg <= ERR_BAD_ARGUMENT;
                  step_reg  <= S_FINISH;
                end else if (region_table_reg[region_index]) begin
                  error_reg <= ERR_REGION_BUSY;
                  step_reg  <= S_FINISH;
                end else begin
                  step_reg <= S_PLC_OP;
                end
              end
              OP_REGION_DEREGISTER: begin
                if (!region_table_reg[region_index]) begin
                  error_reg <= ERR_NOT_FOUND;
                  step_reg  <= S_FINISH;
                end else begin
                  step_reg <= S_PLC_OP;
                end
              end
              OP_CQ_CREATE: begin
                if (bad_reg) begin
                  error_reg <= ERR_BAD_ARGUMENT;
                  step_reg  <= S_FINISH;
                end else if (cq_table_reg[cq_index]) begin
                  error_reg <= ERR_IN_USE;
                  step_reg  <= S_FINISH;
                end else begin
                  step_reg <= S_CMP_OP;
                end
              end
              OP_CQ_DESTROY: begin
                // The reference count is read in this cycle
                if (!cq_table_reg[cq_index]) begin
                  error_reg <= ERR_NOT_FOUND;
                  step_reg  <= S_FINISH;
                end else begin
                  step_reg <= S_REF_CHECK;
                end
              end
              OP_VECTOR_SET: begin
                if (bad_reg) begin
                  error_reg <= ERR_BAD_ARGUMENT;
                  step_reg  <= S_FINISH;
                end else begin
                  step_reg <= S_CMP_OP;
                end
              end
              default: begin
                error_reg <= ERR_BAD_ARGUMENT;
                step_reg  <= S_FINISH;
              end
            endcase
          end
        end

        S_REF_CHECK: begin
          if (ref_rdata != {REF_W{1'b0}}) begin
            error_reg <= ERR_IN_USE;
            step_reg  <= S_FINISH;
          end else begin
            step_reg <= S_CMP_OP;
          end
        end

        // Configuration snapshot of a connection command
        S_CFG_SNAP: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            cfg_reg  <= s_ctx_rsp_data;
            step_reg <= S_CFG_WAIT;
          end
        end

        S_CFG_WAIT: begin
          gen_reg <= cfg_gen;
          case (opcode_reg)
            OP_CONN_CREATE: begin
              gen_reg <= cfg_gen + 1'b1;
              if (!cfg_free) begin
                error_reg <= ERR_IN_USE;
                step_reg  <= S_FINISH;
              end else begin
                step_reg <= S_HASH_QUERY;
              end
            end
            OP_CONN_MODIFY: begin
              if (bad_reg) begin
                error_reg <= ERR_BAD_ARGUMENT;
                step_reg  <= S_FINISH;
              end else if (cfg_free) begin
                error_reg <= ERR_NOT_FOUND;
                step_reg  <= S_FINISH;
              end else if (modify_mask[0]) begin
                step_reg <= S_M_PRATE;
              end else begin
                step_reg <= modify_after_rates(modify_mask[2:1], error_to_ready);
              end
            end
            OP_CONN_DESTROY: begin
              if (cfg_free) begin
                error_reg <= ERR_NOT_FOUND;
                step_reg  <= S_FINISH;
              end else begin
                step_reg <= S_D_HASH;
              end
            end
            default: begin
              if (cfg_free) begin
                error_reg <= ERR_NOT_FOUND;
                step_reg  <= S_FINISH;
              end else begin
                result_reg[0] <= {8'd0, cfg_reg[CAUSE_LO+:8], cfg_gen, 6'd0, cfg_state};
                step_reg      <= S_Q_REQ;
              end
            end
          endcase
        end

        S_HASH_QUERY: begin
          if (hash_done) begin
            sent_reg <= 1'b0;
            if (s_hash_cmd_done_status[0]) begin
              error_reg <= ERR_IN_USE;
              step_reg  <= S_FINISH;
            end else if (cqs_missing) begin
              error_reg <= ERR_NOT_FOUND;
              step_reg  <= S_FINISH;
            end else if (s_hash_cmd_done_status[1]) begin
              error_reg <= ERR_HASH_FULL;
              step_reg  <= S_FINISH;
            end else begin
              step_reg <= S_C_CFG;
            end
          end
        end

        // Create
        S_C_CFG: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_REQ_LOCK;
          end
        end
        S_C_REQ_LOCK: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            step_reg <= s_ctx_rsp_mismatch ? S_C_RSP_LOCK : S_C_REQ_WB;
          end
        end
        S_C_REQ_WB: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_RSP_LOCK;
          end
        end
        S_C_RSP_LOCK: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            step_reg <= s_ctx_rsp_mismatch ? S_C_GAP : S_C_RSP_WB;
          end
        end
        S_C_RSP_WB: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_GAP;
          end
        end
        S_C_GAP: begin
          if (m_gap_cmd_ready) step_reg <= S_C_TIMER;
        end
        S_C_TIMER: begin
          if (m_timer_setup_ready) step_reg <= S_C_PCLR;
        end
        S_C_PCLR: begin
          if (m_pacer_clear_ready) step_reg <= S_C_PRATE;
        end
        S_C_PRATE: begin
          if (m_pacer_rate_ready) step_reg <= S_C_CC;
        end
        S_C_CC: begin
          if (m_cc_rate_ready) step_reg <= S_C_WQ;
        end
        S_C_WQ: begin
          if (wq_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_PLC;
          end
        end
        S_C_PLC: begin
          if (plc_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_C_ACK;
          end
        end
        S_C_ACK: begin
          if (ack_done) begin
            sent_reg  <= 1'b0;
            phase_reg <= 3'd0;
            step_reg  <= S_C_REF;
          end
        end
        S_C_REF: begin
          phase_reg <= phase_reg + 1'b1;
          if (phase_reg == 3'd3) begin
            step_reg <= S_C_HASH;
          end
        end
        S_C_HASH: begin
          if (hash_done) begin
            sent_reg      <= 1'b0;
            result_reg[0] <= {24'd0, gen_reg};
            step_reg      <= S_FINISH;
          end
        end

        // Modify
        S_M_PRATE: begin
          if (m_pacer_rate_ready) step_reg <= S_M_CC;
        end
        S_M_CC: begin
          if (m_cc_rate_ready) step_reg <= modify_after_rates(modify_mask[2:1], error_to_ready);
        end
        S_M_CFG: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= modify_after_cfg(modify_mask[2], error_to_ready);
          end
        end
        S_M_TIMER: begin
          if (m_timer_setup_ready) step_reg <= error_to_ready ? S_M_WQ : S_FINISH;
        end
        S_M_WQ: begin
          if (wq_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_M_ACK;
          end
        end
        S_M_ACK: begin
          if (ack_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_M_EVENT;
          end
        end
        S_M_EVENT: begin
          event_valid_reg <= 1'b1;
          event_data_reg <= {1'b0, 3'd1, `VTR_ST_FLUSHED, 8'd0, conn_index};
          step_reg <= S_FINISH;
        end

        // Destroy
        S_D_HASH: begin
          if (hash_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_D_CFG;
          end
        end
        S_D_CFG: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_D_PCLR;
          end
        end
        S_D_PCLR: begin
          if (m_pacer_clear_ready) step_reg <= S_D_TIMER;
        end
        S_D_TIMER: begin
          if (m_timer_setup_ready) step_reg <= S_D_ACK;
        end

        // The read tags are taken once the pacer, timer and ACKs are stopped,
        // so the set covers every read the connection can still have.
        S_D_ACK: begin
          if (ack_done) begin
            sent_reg     <= 1'b0;
            tag_wait_reg <= tag_busy;
            step_reg     <= S_D_WAIT;
          end
        end
        S_D_WAIT: begin
          tag_wait_reg <= tag_wait_reg & tag_busy;
          if ((tag_wait_reg & tag_busy) == {READ_TAGS{1'b0}}) begin
            step_reg <= S_D_WQ;
          end
        end
        S_D_WQ: begin
          if (wq_done) begin
            sent_reg <= 1'b0;
            step_reg <= S_D_GAP;
          end
        end
        S_D_GAP: begin
          if (m_gap_cmd_ready) begin
            phase_reg <= 3'd0;
            step_reg  <= S_D_REF;
          end
        end
        S_D_REF: begin
          phase_reg <= phase_reg + 1'b1;
          if (phase_reg == 3'd3) begin
            step_reg <= S_D_FREE;
          end
        end
        S_D_FREE: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_FINISH;
          end
        end

        // Query
        S_Q_REQ: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            req_reg  <= s_ctx_rsp_data[`VTR_REQ_W-1:0];
            step_reg <= S_Q_RSP;
          end
        end
        S_Q_RSP: begin
          if (ctx_answer) begin
            sent_reg      <= 1'b0;
            result_reg[1] <= {8'd0, req_reg[`VTR_REQ_NEXT_PSN]};
            result_reg[2] <= {8'd0, req_reg[`VTR_REQ_UNA_PSN]};
            result_reg[4] <= {8'd0, s_ctx_rsp_data[`VTR_RSP_PLACED_PSN]};
            result_reg[5] <= {28'd0, req_reg[`VTR_REQ_RETRY]};
            step_reg      <= S_Q_GAP;
          end
        end

        // The gap tracker and the timers answer with one pulse each
        S_Q_GAP: begin
          if (sent_reg && s_gap_query_valid) begin
            sent_reg      <= 1'b0;
            result_reg[3] <= {8'd0, s_gap_query_expected};
            step_reg      <= S_Q_TIMER;
          end
        end
        S_Q_TIMER: begin
          if (sent_reg && s_timer_query_valid) begin
            sent_reg      <= 1'b0;
            result_reg[6] <= {12'd0, s_timer_query_rto};
            step_reg      <= S_Q_WQ;
          end
        end

        // Consumer indices are the work-queue fetch's done indices, which
        // count flushed descriptors and no read responses.
        S_Q_WQ: begin
          if (wq_query_answer) begin
            sent_reg      <= 1'b0;
            result_reg[7] <= {s_wq_query_rq_done, s_wq_query_sq_done};
            step_reg      <= S_FINISH;
          end
        end

        // Regions, CQs and vectors
        S_PLC_OP: begin
          if (plc_done) begin
            sent_reg <= 1'b0;
            if (s_placement_cmd_done_status != ERR_OK) begin
              error_reg <= s_placement_cmd_done_status;
            end else begin
              region_table_reg[region_index] <= (opcode_reg == OP_REGION_REGISTER);
            end
            step_reg <= S_FINISH;
          end
        end
        S_CMP_OP: begin
          if (cmp_done) begin
            sent_reg <= 1'b0;
            if (s_completion_cmd_done_status != {4'd0, ERR_OK}) begin
              error_reg <= s_completion_cmd_done_status[3:0];
            end else if (opcode_reg == OP_CQ_CREATE) begin
              cq_table_reg[cq_index] <= 1'b1;
            end else if (opcode_reg == OP_CQ_DESTROY) begin
              cq_table_reg[cq_index] <= 1'b0;
            end
            step_reg <= S_FINISH;
          end
        end

        // Error reports
        S_E_SNAP: begin
          if (ctx_answer) begin
            sent_reg <= 1'b0;
            cfg_reg <= s_ctx_rsp_data;
            report_reg <= !s_ctx_rsp_mismatch && (s_ctx_rsp_data[`VTR_CFG_STATE] == `VTR_CS_READY);
            if (s_ctx_rsp_mismatch || (s_ctx_rsp_data[`VTR_CFG_STATE] != `VTR_CS_READY)) begin
              report_done_reg <= report_port_onehot;
              step_reg        <= S_IDLE;
            end else begin
              step_reg <= S_E_WB;
            end
          end
        end
        S_E_WB: begin
          if (ctx_fire) begin
            sent_reg <= 1'b0;
            step_reg <= S_E_EVENT;
          end
        end
        S_E_EVENT: begin
          event_valid_reg <= 1'b1;
          event_data_reg <= {
            1'b0, 3'd1, report_status_reg, 8'd0, {(12 - CONN_W) {1'b0}}, report_conn_reg
          };
          report_reg <= 1'b0;
          report_done_reg <= report_port_onehot;
          step_reg <= S_IDLE;
        end

        default: begin
          busy_reg <= pending_reg;
          step_reg <= S_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================

  assign cmd_busy = busy_reg;
  assign cmd_opcode = opcode_reg;
  assign cmd_error = {4'd0, error_reg};
  assign cq_table = cq_table_reg;
  assign m_event_valid = event_valid_reg;
  assign m_event_data = event_data_reg;
  assign m_error_done = report_done_reg;

  genvar result_word;
  generate
    for (result_word = 0; result_word < 8; result_word = result_word + 1) begin : g_result
      assign cmd_results[32*result_word+:32] = result_reg[result_word];
    end
  endgenerate

endmodule
