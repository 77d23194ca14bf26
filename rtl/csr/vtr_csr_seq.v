// Command dispatch: the mailbox, error report selection and the two sequencers.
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

  localparam REF_W = 14;  // a connection may name one CQ twice
  localparam ERR_PORT_W = (ERROR_PORTS > 1) ? $clog2(ERROR_PORTS) : 1;
  localparam PICK_PORTS = 1 << ERR_PORT_W;  // every pick value names a port

  localparam STEP_W = 6;

  `include "vtr_csr_steps.vh"

  // ==========================================================================
  // MAILBOX
  // ==========================================================================

  reg               pending_reg;  // opcode accepted, not yet started
  reg               busy_reg;
  reg  [       7:0] opcode_reg;
  reg  [       3:0] error_reg;

  wire              conn_done;
  wire [       3:0] conn_error;
  wire              table_done;
  wire [       3:0] table_error;
  wire [STEP_W-1:0] conn_step;
  wire              table_idle;
  wire              sweep_done;

  assign init_done = sweep_done && units_init_done;

  wire conn_command = (opcode_reg == OP_CONN_CREATE) || (opcode_reg == OP_CONN_MODIFY) ||
      (opcode_reg == OP_CONN_DESTROY) || (opcode_reg == OP_CONN_QUERY);
  wire table_command = (opcode_reg == OP_REGION_REGISTER) ||
      (opcode_reg == OP_REGION_DEREGISTER) || (opcode_reg == OP_CQ_CREATE) ||
      (opcode_reg == OP_CQ_DESTROY) || (opcode_reg == OP_VECTOR_SET);

  // Commands and error reports start only with both sequencers at rest
  wire idle = (conn_step == S_IDLE) && table_idle;
  wire take_report;
  wire take_command = idle && init_done && pending_reg;
  wire start_conn = take_command && conn_command;
  wire start_table = take_command && table_command;
  wire refuse = take_command && !conn_command && !table_command;

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
      busy_reg    <= 1'b0;
      opcode_reg  <= 8'd0;
      error_reg   <= ERR_OK;
    end else begin
      if (s_start_valid) begin
        pending_reg <= 1'b1;
        busy_reg    <= 1'b1;
        opcode_reg  <= s_start_opcode;
        error_reg   <= ERR_OK;
      end else if (s_init_refused) begin
        opcode_reg <= s_start_opcode;
        error_reg  <= ERR_INITIALIZING;
      end

      if (take_command) begin
        pending_reg <= 1'b0;
      end

      // Unknown opcodes finish here
      if (refuse) begin
        busy_reg  <= 1'b0;
        error_reg <= ERR_BAD_ARGUMENT;
      end else if (conn_done) begin
        busy_reg  <= pending_reg;
        error_reg <= conn_error;
      end else if (table_done) begin
        busy_reg  <= pending_reg;
        error_reg <= table_error;
      end
    end
  end

  assign cmd_busy   = busy_reg;
  assign cmd_opcode = opcode_reg;
  assign cmd_error  = {4'd0, error_reg};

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

  // A report waits behind an accepted opcode, so it is served after that command
  assign take_report = idle && init_done && report_any && !pending_reg;

  genvar error_port;
  generate
    for (error_port = 0; error_port < ERROR_PORTS; error_port = error_port + 1) begin : g_ready
      localparam [ERR_PORT_W-1:0] PORT_ID = error_port;
      assign s_error_ready[error_port] = take_report && (report_pick == PORT_ID);
    end
  endgenerate

  // ==========================================================================
  // ARGUMENTS AND PAYLOADS
  // ==========================================================================

  wire [`VTR_CONN_IDX_W-1:0] conn_index;
  wire [                3:0] modify_mask;
  wire [      `VTR_CQ_W-1:0] conn_send_cq;
  wire [      `VTR_CQ_W-1:0] conn_recv_cq;
  wire [  `VTR_REGION_W-1:0] region_index;
  wire [      `VTR_CQ_W-1:0] cq_index;
  wire                       index_bad;
  wire                       create_bad;
  wire                       modify_bad;
  wire                       cq_bad;
  wire                       vector_bad;
  wire                       region_shape_bad;
  wire [               32:0] region_low_sum;
  wire [               31:0] region_base_high;
  wire [               31:0] region_length_high;

  wire [                2:0] conn_phase;
  wire [     `VTR_CFG_W-1:0] conn_cfg;
  wire [     `VTR_GEN_W-1:0] conn_gen;
  wire                       conn_report;
  wire [         CONN_W-1:0] conn_report_conn;
  wire [      `VTR_ST_W-1:0] conn_report_status;

  vtr_csr_payload #(
      .CONN_COUNT(CONN_COUNT),
      .STEP_W    (STEP_W)
  ) u_payload (
      .args(args),
      .step_reg(conn_step),
      .opcode_reg(opcode_reg),
      .cfg_reg(conn_cfg),
      .gen_reg(conn_gen),
      .report_reg(conn_report),
      .report_conn_reg(conn_report_conn),
      .report_status_reg(conn_report_status),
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

  wire [REF_W-1:0] ref_count;
  wire             ref_probe;

  vtr_csr_refs #(
      .REF_W(REF_W)
  ) u_refs (
      .clk        (clk),
      .rst        (rst),
      .sweep_done (sweep_done),
      .count_up   (conn_step == S_C_REF),
      .count_down (conn_step == S_D_REF),
      .phase      (conn_phase),
      .new_send_cq(conn_send_cq),
      .new_recv_cq(conn_recv_cq),
      .old_send_cq(conn_cfg[`VTR_CFG_SEND_CQ]),
      .old_recv_cq(conn_cfg[`VTR_CFG_RECV_CQ]),
      .probe      (ref_probe),
      .probe_cq   (cq_index),
      .count      (ref_count)
  );

  // ==========================================================================
  // CONNECTION COMMANDS AND ERROR REPORTS
  // ==========================================================================

  wire conn_placement_valid;
  wire table_placement_valid;

  vtr_csr_conn_seq #(
      .CONN_COUNT (CONN_COUNT),
      .READ_TAGS  (READ_TAGS),
      .ERROR_PORTS(ERROR_PORTS),
      .STEP_W     (STEP_W)
  ) u_conn (
      .clk                       (clk),
      .rst                       (rst),
      .start_command             (start_conn),
      .start_report              (take_report),
      .opcode                    (opcode_reg),
      .results_clear             (s_start_valid),
      .report_ports              (s_error_ready),
      .report_conn               (pick_conn[report_pick*CONN_W+:CONN_W]),
      .report_gen                (pick_gen[report_pick*`VTR_GEN_W+:`VTR_GEN_W]),
      .report_status             (pick_status[report_pick*`VTR_ST_W+:`VTR_ST_W]),
      .done                      (conn_done),
      .error                     (conn_error),
      .results                   (cmd_results),
      .m_error_done              (m_error_done),
      .m_event_valid             (m_event_valid),
      .m_event_data              (m_event_data),
      .step                      (conn_step),
      .phase                     (conn_phase),
      .cfg                       (conn_cfg),
      .gen                       (conn_gen),
      .report                    (conn_report),
      .report_conn_held          (conn_report_conn),
      .report_status_held        (conn_report_status),
      .conn_index                (conn_index),
      .modify_mask               (modify_mask),
      .conn_send_cq              (conn_send_cq),
      .conn_recv_cq              (conn_recv_cq),
      .index_bad                 (index_bad),
      .create_bad                (create_bad),
      .modify_bad                (modify_bad),
      .cq_table                  (cq_table),
      .m_ctx_req_valid           (m_ctx_req_valid),
      .m_ctx_req_ready           (m_ctx_req_ready),
      .s_ctx_rsp_valid           (s_ctx_rsp_valid),
      .s_ctx_rsp_ready           (s_ctx_rsp_ready),
      .s_ctx_rsp_data            (s_ctx_rsp_data),
      .s_ctx_rsp_mismatch        (s_ctx_rsp_mismatch),
      .m_hash_cmd_valid          (m_hash_cmd_valid),
      .m_hash_cmd_ready          (m_hash_cmd_ready),
      .s_hash_cmd_done_valid     (s_hash_cmd_done_valid),
      .s_hash_cmd_done_status    (s_hash_cmd_done_status),
      .m_gap_cmd_valid           (m_gap_cmd_valid),
      .m_gap_cmd_ready           (m_gap_cmd_ready),
      .m_timer_setup_valid       (m_timer_setup_valid),
      .m_timer_setup_ready       (m_timer_setup_ready),
      .m_pacer_clear_valid       (m_pacer_clear_valid),
      .m_pacer_clear_ready       (m_pacer_clear_ready),
      .m_pacer_rate_valid        (m_pacer_rate_valid),
      .m_pacer_rate_ready        (m_pacer_rate_ready),
      .m_cc_rate_valid           (m_cc_rate_valid),
      .m_cc_rate_ready           (m_cc_rate_ready),
      .m_gap_query_valid         (m_gap_query_valid),
      .m_gap_query_ready         (m_gap_query_ready),
      .s_gap_query_valid         (s_gap_query_valid),
      .s_gap_query_expected      (s_gap_query_expected),
      .m_timer_query_valid       (m_timer_query_valid),
      .m_timer_query_ready       (m_timer_query_ready),
      .s_timer_query_valid       (s_timer_query_valid),
      .s_timer_query_rto         (s_timer_query_rto),
      .m_wq_query_valid          (m_wq_query_valid),
      .m_wq_query_ready          (m_wq_query_ready),
      .s_wq_query_valid          (s_wq_query_valid),
      .s_wq_query_ready          (s_wq_query_ready),
      .s_wq_query_sq_done        (s_wq_query_sq_done),
      .s_wq_query_rq_done        (s_wq_query_rq_done),
      .tag_busy                  (tag_busy),
      .m_wq_cmd_valid            (m_wq_cmd_valid),
      .m_wq_cmd_ready            (m_wq_cmd_ready),
      .s_wq_cmd_done_valid       (s_wq_cmd_done_valid),
      .m_placement_cmd_valid     (conn_placement_valid),
      .m_placement_cmd_ready     (m_placement_cmd_ready),
      .s_placement_cmd_done_valid(s_placement_cmd_done_valid),
      .m_ack_cmd_valid           (m_ack_cmd_valid),
      .m_ack_cmd_ready           (m_ack_cmd_ready),
      .s_ack_cmd_done_valid      (s_ack_cmd_done_valid)
  );

  // ==========================================================================
  // REGION, CQ AND VECTOR COMMANDS
  // ==========================================================================

  vtr_csr_table_seq #(
      .REF_W(REF_W)
  ) u_table (
      .clk                         (clk),
      .rst                         (rst),
      .start                       (start_table),
      .opcode                      (opcode_reg),
      .idle                        (table_idle),
      .done                        (table_done),
      .error                       (table_error),
      .region_index                (region_index),
      .cq_index                    (cq_index),
      .region_shape_bad            (region_shape_bad),
      .region_low_sum              (region_low_sum),
      .region_base_high            (region_base_high),
      .region_length_high          (region_length_high),
      .cq_bad                      (cq_bad),
      .vector_bad                  (vector_bad),
      .cq_table                    (cq_table),
      .probe                       (ref_probe),
      .ref_count                   (ref_count),
      .m_placement_cmd_valid       (table_placement_valid),
      .m_placement_cmd_ready       (m_placement_cmd_ready),
      .s_placement_cmd_done_valid  (s_placement_cmd_done_valid),
      .s_placement_cmd_done_status (s_placement_cmd_done_status),
      .m_completion_cmd_valid      (m_completion_cmd_valid),
      .m_completion_cmd_ready      (m_completion_cmd_ready),
      .s_completion_cmd_done_valid (s_completion_cmd_done_valid),
      .s_completion_cmd_done_status(s_completion_cmd_done_status)
  );

  // Create sends the connection to placement, and region commands send regions
  assign m_placement_cmd_valid = conn_placement_valid || table_placement_valid;

endmodule
