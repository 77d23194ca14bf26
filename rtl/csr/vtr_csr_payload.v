// Argument decode, argument checks and unit operation payloads of the command sequencer.
`include "vtr_defs.vh"

module vtr_csr_payload #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter CONN_W     = $clog2(CONN_COUNT),  // derived
    parameter STEP_W     = 6
) (
    input wire [24*32-1:0] args,
    input wire [STEP_W-1:0] step_reg,
    input wire [7:0] opcode_reg,
    input wire [`VTR_CFG_W-1:0] cfg_reg,
    input wire [`VTR_GEN_W-1:0] gen_reg,
    input wire report_reg,
    input wire [CONN_W-1:0] report_conn_reg,
    input wire [`VTR_ST_W-1:0] report_status_reg,

    // DECODED FIELDS AND CHECKS
    output wire [`VTR_CONN_IDX_W-1:0] conn_index,
    output wire [3:0] modify_mask,
    output wire [`VTR_CQ_W-1:0] conn_send_cq,
    output wire [`VTR_CQ_W-1:0] conn_recv_cq,
    output wire [`VTR_REGION_W-1:0] region_index,
    output wire [`VTR_CQ_W-1:0] cq_index,
    output wire index_bad,
    output wire create_bad,
    output wire modify_bad,
    output wire cq_bad,
    output wire vector_bad,
    output wire region_shape_bad,
    output wire [32:0] region_low_sum,
    output wire [31:0] region_base_high,
    output wire [31:0] region_length_high,

    // UNIT OPERATION PAYLOADS
    output reg  [  `VTR_CTX_OP_W-1:0] m_ctx_req_op,
    output reg  [ `VTR_CTX_REC_W-1:0] m_ctx_req_rec,
    output wire [         CONN_W-1:0] m_ctx_req_conn,
    output wire [     `VTR_GEN_W-1:0] m_ctx_req_gen,
    output reg  [     `VTR_CFG_W-1:0] m_ctx_req_data,
    output reg  [                1:0] m_hash_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_hash_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_hash_cmd_gen,
    output wire [`VTR_CONN_NUM_W-1:0] m_hash_cmd_data,
    output wire                       m_gap_cmd_destroy,
    output wire [         CONN_W-1:0] m_gap_cmd_conn,
    output wire [     `VTR_PSN_W-1:0] m_gap_cmd_psn,
    output wire [     `VTR_GEN_W-1:0] m_gap_cmd_gen,
    output wire [         CONN_W-1:0] m_timer_setup_conn,
    output wire                       m_timer_setup_destroy,
    output wire                       m_timer_setup_modify,
    output wire [     `VTR_RTO_W-1:0] m_timer_setup_rto,
    output wire [         CONN_W-1:0] m_gap_query_conn,
    output wire [         CONN_W-1:0] m_timer_query_conn,
    output wire [         CONN_W-1:0] m_wq_query_conn,
    output wire [         CONN_W-1:0] m_pacer_clear_conn,
    output wire [         CONN_W-1:0] m_pacer_rate_conn,
    output wire [    `VTR_RATE_W-1:0] m_pacer_rate_peak,
    output wire [    `VTR_RATE_W-1:0] m_pacer_rate_average,
    output wire [               31:0] m_pacer_rate_burst,
    output wire [         CONN_W-1:0] m_cc_rate_conn,
    output wire [    `VTR_RATE_W-1:0] m_cc_rate_peak,
    output wire [     `VTR_GEN_W-1:0] m_cc_rate_gen,
    output reg  [                1:0] m_placement_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_placement_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_placement_cmd_gen,
    output wire [              247:0] m_placement_cmd_data,
    output reg  [                1:0] m_wq_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_wq_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_wq_cmd_gen,
    output wire [              155:0] m_wq_cmd_data,
    output reg  [                1:0] m_completion_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_completion_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_completion_cmd_gen,
    output wire [              127:0] m_completion_cmd_data,
    output reg  [                1:0] m_ack_cmd_op,
    output wire [`VTR_CONN_IDX_W-1:0] m_ack_cmd_index,
    output wire [     `VTR_GEN_W-1:0] m_ack_cmd_gen,
    output wire [               23:0] m_ack_cmd_data
);

  `include "vtr_csr_steps.vh"

  localparam [31:0] RATE_MIN = 32'h0000F5C3;
  localparam [31:0] RATE_MAX = 32'h25800000;
  localparam [19:0] RTO_MIN = `VTR_RTO_MIN_TICKS;
  localparam [19:0] RTO_MAX = `VTR_RTO_MAX_TICKS;

  localparam [1:0] HASH_QUERY = 2'd0;
  localparam [1:0] HASH_INSERT = 2'd1;
  localparam [1:0] HASH_REMOVE = 2'd2;
  localparam [1:0] UNIT_CREATE = 2'd0;
  localparam [1:0] UNIT_DESTROY = 2'd1;
  localparam [1:0] UNIT_ERROR = 2'd2;
  localparam [1:0] PLC_REGISTER = 2'd0;
  localparam [1:0] PLC_DEREGISTER = 2'd1;
  localparam [1:0] PLC_CONN = 2'd2;
  localparam [1:0] CMP_CQ_CREATE = 2'd0;
  localparam [1:0] CMP_CQ_DESTROY = 2'd1;
  localparam [1:0] CMP_VECTOR_SET = 2'd3;

  wire [`VTR_CS_W-1:0] cfg_state = cfg_reg[`VTR_CFG_STATE];

  // ==========================================================================
  // ARGUMENT FIELDS
  // ==========================================================================

  wire [31:0] arg[0:23];

  genvar word;
  generate
    for (word = 0; word < 24; word = word + 1) begin : g_arg
      assign arg[word] = args[32*word+:32];
    end
  endgenerate

  assign conn_index = arg[0][11:0];
  wire [`VTR_MTU_W-1:0] conn_mtu = arg[0][13:12];
  wire conn_rtx_mode = arg[0][14];
  wire conn_ipv6 = arg[0][15];
  wire [3:0] conn_sq_log = arg[0][19:16];
  wire [3:0] conn_rq_log = arg[0][23:20];
  wire [23:0] conn_local_number = arg[1][23:0];
  wire [23:0] conn_remote_number = arg[2][23:0];
  wire [47:0] conn_remote_mac = {arg[4][15:0], arg[3]};
  wire [15:0] conn_sport = arg[4][31:16];
  wire [127:0] conn_remote_ip = conn_ipv6 ? {arg[8], arg[7], arg[6], arg[5]} : {96'd0, arg[5]};
  wire [15:0] conn_pd = arg[9][15:0];
  assign conn_send_cq = arg[10][9:0];
  assign conn_recv_cq = arg[10][25:16];
  wire [63:0] conn_sq_base = {arg[12], arg[11]};
  wire [63:0] conn_rq_base = {arg[14], arg[13]};
  wire [23:0] conn_send_psn = arg[15][23:0];
  wire [23:0] conn_recv_psn = arg[16][23:0];
  wire [19:0] conn_rto = arg[17][19:0];
  wire [31:0] conn_peak = arg[18];
  wire [31:0] conn_average = arg[19];
  wire [31:0] conn_burst = arg[20];
  assign modify_mask  = arg[21][3:0];

  assign region_index = arg[0][9:0];
  wire [`VTR_ACC_W-1:0] region_rights = arg[0][19:16];
  wire [`VTR_PAGE_W-1:0] region_page = arg[0][25:24];
  wire [31:0] region_key = arg[1];
  wire [15:0] region_pd = arg[2][15:0];
  wire [63:0] region_base = {arg[4], arg[3]};
  wire [63:0] region_length = {arg[6], arg[5]};
  wire [63:0] region_table = {arg[8], arg[7]};

  assign cq_index = arg[0][9:0];
  wire [3:0] cq_log = arg[0][19:16];
  wire [11:0] cq_base_low = arg[1][11:0];
  wire [15:0] cq_mod_count = arg[3][15:0];

  wire [`VTR_VECTOR_W-1:0] vector_index = arg[0][5:0];
  wire [1:0] vector_addr_low = arg[1][1:0];

  // ==========================================================================
  // ARGUMENT CHECKS
  // ==========================================================================

  // Ring bases align to the ring size in bytes, capped at a 4 KiB page
  function [11:0] align_mask;
    input [3:0] log_entries;
    input [3:0] entry_shift;
    reg [4:0] shift;
    begin
      shift = {1'b0, log_entries} + {1'b0, entry_shift};
      if (shift >= 5'd12) begin
        align_mask = 12'hFFF;
      end else begin
        align_mask = (12'd1 << shift) - 12'd1;
      end
    end
  endfunction

  assign index_bad = ({1'b0, conn_index} >= CONN_COUNT);
  wire rto_bad = (conn_rto < RTO_MIN) || (conn_rto > RTO_MAX);
  wire rates_bad = (conn_peak < RATE_MIN) || (conn_peak > RATE_MAX) ||
      (conn_average < RATE_MIN) || (conn_average > RATE_MAX) || (conn_average > conn_peak) ||
      (conn_burst == 32'd0) || ({3'd0, conn_burst} >= {conn_average, 3'd0});
  wire sq_base_bad = |(conn_sq_base[11:0] & align_mask(conn_sq_log, 4'd6));
  wire rq_base_bad = |(conn_rq_base[11:0] & align_mask(conn_rq_log, 4'd5));
  assign create_bad = index_bad || (conn_mtu == 2'd3) || (conn_sq_log == 4'd0) ||
      (conn_rq_log == 4'd0) || sq_base_bad || rq_base_bad || rto_bad || rates_bad;
  assign modify_bad = index_bad || (modify_mask[0] && rates_bad) || (modify_mask[2] && rto_bad);

  assign region_low_sum = {1'b0, region_base[31:0]} + {1'b0, region_length[31:0]};
  assign region_shape_bad = (region_key[`VTR_KEY_INDEX] != region_index) ||
      (region_length == 64'd0) || (region_page == 2'd3) || (region_table[5:0] != 6'd0);

  assign cq_bad = (cq_log == 4'd0) || |(cq_base_low & align_mask(
      cq_log, 4'd5
  )) || (cq_mod_count == 16'd0);
  assign vector_bad = (vector_addr_low != 2'b00);


  // ==========================================================================
  // PAYLOADS
  // ==========================================================================

  wire [CONN_W-1:0] op_conn = report_reg ? report_conn_reg : conn_index[CONN_W-1:0];

  // New configuration record at create
  reg [`VTR_CFG_W-1:0] create_cfg;
  always @(*) begin
    create_cfg                       = {`VTR_CFG_W{1'b0}};
    create_cfg[`VTR_CFG_STATE]       = `VTR_CS_READY;
    create_cfg[`VTR_CFG_GEN]         = gen_reg;
    create_cfg[`VTR_CFG_MTU]         = conn_mtu;
    create_cfg[`VTR_CFG_RTX_MODE]    = conn_rtx_mode;
    create_cfg[`VTR_CFG_IPV6]        = conn_ipv6;
    create_cfg[`VTR_CFG_LOCAL_CONN]  = conn_local_number;
    create_cfg[`VTR_CFG_REMOTE_CONN] = conn_remote_number;
    create_cfg[`VTR_CFG_REMOTE_MAC]  = conn_remote_mac;
    create_cfg[`VTR_CFG_UDP_SPORT]   = conn_sport;
    create_cfg[`VTR_CFG_REMOTE_IP]   = conn_remote_ip;
    create_cfg[`VTR_CFG_PD]          = conn_pd;
    create_cfg[`VTR_CFG_SEND_CQ]     = conn_send_cq;
    create_cfg[`VTR_CFG_RECV_CQ]     = conn_recv_cq;
    create_cfg[`VTR_CFG_SQ_LOG]      = conn_sq_log;
    create_cfg[`VTR_CFG_RQ_LOG]      = conn_rq_log;
    create_cfg[`VTR_CFG_SQ_BASE]     = conn_sq_base;
    create_cfg[`VTR_CFG_RQ_BASE]     = conn_rq_base;
    create_cfg[`VTR_CFG_RTO_INIT]    = conn_rto;
  end

  // Modified configuration record
  reg [`VTR_CFG_W-1:0] modify_cfg;
  always @(*) begin
    modify_cfg = cfg_reg;
    if (modify_mask[1]) begin
      modify_cfg[`VTR_CFG_RTX_MODE] = conn_rtx_mode;
    end
    if (modify_mask[2]) begin
      modify_cfg[`VTR_CFG_RTO_INIT] = conn_rto;
    end
    if (modify_mask[3] && (cfg_state == `VTR_CS_READY)) begin
      modify_cfg[`VTR_CFG_STATE]      = `VTR_CS_ERROR;
      modify_cfg[CAUSE_LO+:`VTR_ST_W] = `VTR_ST_FLUSHED;
    end
  end

  reg [`VTR_CFG_W-1:0] error_cfg;
  always @(*) begin
    error_cfg                      = cfg_reg;
    error_cfg[`VTR_CFG_STATE]      = `VTR_CS_ERROR;
    error_cfg[CAUSE_LO+:`VTR_ST_W] = report_status_reg;
  end

  // Initial requester and responder records
  reg [`VTR_REQ_W-1:0] req_init;
  reg [`VTR_RSP_W-1:0] rsp_init;
  always @(*) begin
    req_init                      = {`VTR_REQ_W{1'b0}};
    req_init[`VTR_REQ_NEXT_PSN]   = conn_send_psn;
    req_init[`VTR_REQ_UNA_PSN]    = conn_send_psn;
    req_init[`VTR_REQ_HIGH_SACK]  = conn_send_psn;
    rsp_init                      = {`VTR_RSP_W{1'b0}};
    rsp_init[`VTR_RSP_PLACED_PSN] = conn_recv_psn;
  end

  always @(*) begin
    m_ctx_req_op   = `VTR_CTX_OP_WRITEBACK;
    m_ctx_req_rec  = `VTR_CTX_REC_CFG;
    m_ctx_req_data = {`VTR_CFG_W{1'b0}};
    case (step_reg)
      S_CFG_SNAP, S_E_SNAP: begin
        m_ctx_req_op = `VTR_CTX_OP_SNAPSHOT;
      end
      S_Q_REQ: begin
        m_ctx_req_op  = `VTR_CTX_OP_SNAPSHOT;
        m_ctx_req_rec = `VTR_CTX_REC_REQ;
      end
      S_Q_RSP: begin
        m_ctx_req_op  = `VTR_CTX_OP_SNAPSHOT;
        m_ctx_req_rec = `VTR_CTX_REC_RSP;
      end
      S_C_CFG: begin
        m_ctx_req_data = create_cfg;
      end
      S_C_REQ_LOCK: begin
        m_ctx_req_op  = `VTR_CTX_OP_LOCK;
        m_ctx_req_rec = `VTR_CTX_REC_REQ;
      end
      S_C_REQ_WB: begin
        m_ctx_req_rec  = `VTR_CTX_REC_REQ;
        m_ctx_req_data = {{(`VTR_CFG_W - `VTR_REQ_W) {1'b0}}, req_init};
      end
      S_C_RSP_LOCK: begin
        m_ctx_req_op  = `VTR_CTX_OP_LOCK;
        m_ctx_req_rec = `VTR_CTX_REC_RSP;
      end
      S_C_RSP_WB: begin
        m_ctx_req_rec  = `VTR_CTX_REC_RSP;
        m_ctx_req_data = {{(`VTR_CFG_W - `VTR_RSP_W) {1'b0}}, rsp_init};
      end
      S_M_CFG: begin
        m_ctx_req_data = modify_cfg;
      end
      S_D_CFG: begin
        m_ctx_req_data = cfg_reg;
        m_ctx_req_data[`VTR_CFG_STATE] = `VTR_CS_DRAIN;
      end
      S_D_FREE: begin
        m_ctx_req_data = cfg_reg;
        m_ctx_req_data[`VTR_CFG_STATE] = `VTR_CS_FREE;
      end
      S_E_WB: begin
        m_ctx_req_data = error_cfg;
      end
      default: begin
      end
    endcase
  end

  assign m_ctx_req_conn = op_conn;
  assign m_ctx_req_gen  = gen_reg;

  always @(*) begin
    case (step_reg)
      S_C_HASH: m_hash_cmd_op = HASH_INSERT;
      S_D_HASH: m_hash_cmd_op = HASH_REMOVE;
      default:  m_hash_cmd_op = HASH_QUERY;
    endcase
  end
  assign m_hash_cmd_index = conn_index;
  assign m_hash_cmd_gen = gen_reg;
  assign m_hash_cmd_data = (step_reg == S_D_HASH) ? cfg_reg[`VTR_CFG_LOCAL_CONN] :
      conn_local_number;

  assign m_gap_cmd_destroy = (step_reg == S_D_GAP);
  assign m_gap_cmd_conn = op_conn;
  assign m_gap_cmd_psn = conn_recv_psn;
  assign m_gap_cmd_gen = gen_reg;
  assign m_timer_setup_conn = op_conn;
  assign m_timer_setup_destroy = (step_reg == S_D_TIMER);
  assign m_timer_setup_modify = (step_reg == S_M_TIMER);
  assign m_gap_query_conn = op_conn;
  assign m_timer_query_conn = op_conn;
  assign m_wq_query_conn = op_conn;
  assign m_timer_setup_rto = conn_rto;
  assign m_pacer_clear_conn = op_conn;
  assign m_pacer_rate_conn = op_conn;
  assign m_pacer_rate_peak = conn_peak;
  assign m_pacer_rate_average = conn_average;
  assign m_pacer_rate_burst = conn_burst;
  assign m_cc_rate_conn = op_conn;
  assign m_cc_rate_peak = conn_peak;
  assign m_cc_rate_gen = gen_reg;

  always @(*) begin
    case (step_reg)
      S_M_WQ:  m_wq_cmd_op = UNIT_ERROR;
      S_D_WQ:  m_wq_cmd_op = UNIT_DESTROY;
      default: m_wq_cmd_op = UNIT_CREATE;
    endcase
    case (step_reg)
      S_M_ACK: m_ack_cmd_op = UNIT_ERROR;
      S_D_ACK: m_ack_cmd_op = UNIT_DESTROY;
      default: m_ack_cmd_op = UNIT_CREATE;
    endcase
    if (step_reg == S_C_PLC) begin
      m_placement_cmd_op = PLC_CONN;
    end else if (opcode_reg == OP_REGION_DEREGISTER) begin
      m_placement_cmd_op = PLC_DEREGISTER;
    end else begin
      m_placement_cmd_op = PLC_REGISTER;
    end
    if (opcode_reg == OP_CQ_DESTROY) begin
      m_completion_cmd_op = CMP_CQ_DESTROY;
    end else if (opcode_reg == OP_VECTOR_SET) begin
      m_completion_cmd_op = CMP_VECTOR_SET;
    end else begin
      m_completion_cmd_op = CMP_CQ_CREATE;
    end
  end

  assign m_wq_cmd_index = conn_index;
  assign m_wq_cmd_gen = gen_reg;
  assign m_wq_cmd_data = {
    conn_recv_cq, conn_send_cq, conn_rq_log, conn_sq_log, conn_rq_base, conn_sq_base
  };
  assign m_ack_cmd_index = conn_index;
  assign m_ack_cmd_gen = gen_reg;
  assign m_ack_cmd_data = conn_send_psn;

  assign m_placement_cmd_index = (step_reg == S_C_PLC) ? conn_index : {2'd0, region_index};
  assign m_placement_cmd_gen = (step_reg == S_C_PLC) ? gen_reg : {`VTR_GEN_W{1'b0}};
  assign m_placement_cmd_data = {
    conn_mtu,
    region_page,
    region_rights,
    (step_reg == S_C_PLC) ? conn_pd : region_pd,
    region_key,
    region_table,
    region_length,
    region_base
  };

  assign m_completion_cmd_index = (opcode_reg == OP_VECTOR_SET) ? {6'd0, vector_index} :
      {2'd0, cq_index};
  assign m_completion_cmd_gen = {`VTR_GEN_W{1'b0}};
  assign m_completion_cmd_data = {arg[3], arg[2], arg[1], arg[0]};

  assign region_base_high = region_base[63:32];
  assign region_length_high = region_length[63:32];

endmodule
