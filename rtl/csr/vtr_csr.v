// Register block: AXI4-Lite slave, mailbox, doorbells, events and statistics.
`include "vtr_defs.vh"

module vtr_csr #(
    parameter CONN_COUNT  = `VTR_CONN_MAX,
    parameter GAP_RANGES  = `VTR_GAP_RANGES_MAX,
    parameter READ_TAGS   = `VTR_TAG_MAX,
    parameter ERROR_PORTS = 4,
    parameter CONN_W      = $clog2(CONN_COUNT)    // derived
) (
    input  wire clk,
    input  wire rst,
    input  wire units_init_done,
    output wire init_done,

    // AXI4-LITE SLAVE
    input  wire [`VTR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`VTR_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`VTR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`VTR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // GLOBAL REGISTERS
    output wire                   cfg_enable,
    output wire [           47:0] cfg_local_mac,
    output wire [           31:0] cfg_local_ip4,
    output wire [          127:0] cfg_local_ip6,
    output wire [           15:0] cfg_udp_port,
    output wire [            6:0] cfg_send_credit,
    output wire [`VTR_CREDIT_W-1:0] cfg_recv_credit,
    output wire [            6:0] cfg_ack_coalesce,
    output wire [           15:0] cfg_cc_decrease,
    output wire [           15:0] cfg_cc_interval,
    output wire [`VTR_RATE_W-1:0] cfg_cc_increase,
    output wire [           15:0] cfg_cc_sweep,
    output wire [ `VTR_RTO_W-1:0] cfg_rnr_delay,
    output wire [            3:0] cfg_retry_limit,

    // CONTEXT STORE CLIENT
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
    input  wire                       s_ack_cmd_done_valid,

    // DOORBELLS
    output wire                 m_wq_db_valid,
    input  wire                 m_wq_db_ready,
    output wire                 m_wq_db_recv,
    output wire [   CONN_W-1:0] m_wq_db_conn,
    output wire [         15:0] m_wq_db_index,
    output wire                 m_cq_db_valid,
    input  wire                 m_cq_db_ready,
    output wire [`VTR_CQ_W-1:0] m_cq_db_cq,
    output wire [         15:0] m_cq_db_index,
    output wire                 m_cq_db_arm,
    input  wire                 wq_db_ignored,
    input  wire                 cq_db_ignored,

    // ERRORS AND EVENTS
    input  wire [           ERROR_PORTS-1:0] s_error_valid,
    output wire [           ERROR_PORTS-1:0] s_error_ready,
    input  wire [    ERROR_PORTS*CONN_W-1:0] s_error_conn,
    input  wire [ERROR_PORTS*`VTR_GEN_W-1:0] s_error_gen,
    input  wire [ ERROR_PORTS*`VTR_ST_W-1:0] s_error_status,
    output wire [           ERROR_PORTS-1:0] m_error_done,
    input  wire                              s_cq_event_valid,
    output wire                              s_cq_event_ready,
    input  wire [             `VTR_CQ_W-1:0] s_cq_event_cq,
    input  wire [                       7:0] s_cq_event_cause,
    output wire                              m_event_irq_valid,
    input  wire                              m_event_irq_ready,
    output wire [         `VTR_VECTOR_W-1:0] m_event_irq_vector,

    // STATISTICS
    input wire [              1:0] stat_drop_valid,      // receive parser and admission
    input wire [2*`VTR_DROP_W-1:0] stat_drop_cause,
    input wire [           45:0] stat_inc,             // two bits per counter at 0x2100
    input wire                   stat_tx_frame_valid,
    input wire [           15:0] stat_tx_frame_bytes,
    input wire                   stat_rx_frame_valid,
    input wire [           16:0] stat_rx_frame_bytes,
    input wire                   stat_release_valid,
    input wire [           15:0] stat_release_late,
    input wire                   stat_port_valid,
    input wire [           31:0] stat_port_late
);

  // ==========================================================================
  // CONSTANTS
  // ==========================================================================

  localparam [31:0] ID_VALUE = 32'h5654524E;
  localparam [31:0] VERSION_VALUE = 32'h00010000;

  // Word addresses (byte address bits 15:2)
  localparam [13:0] A_ID = 14'h0000;
  localparam [13:0] A_VERSION = 14'h0001;
  localparam [13:0] A_PARAMS = 14'h0002;
  localparam [13:0] A_CONTROL = 14'h0004;
  localparam [13:0] A_STATUS = 14'h0005;
  localparam [13:0] A_MAC_LO = 14'h0008;
  localparam [13:0] A_MAC_HI = 14'h0009;
  localparam [13:0] A_IP4 = 14'h000A;
  localparam [13:0] A_IP6_0 = 14'h000C;
  localparam [13:0] A_IP6_1 = 14'h000D;
  localparam [13:0] A_IP6_2 = 14'h000E;
  localparam [13:0] A_IP6_3 = 14'h000F;
  localparam [13:0] A_UDP_PORT = 14'h0010;
  localparam [13:0] A_DESC_CREDIT = 14'h0011;
  localparam [13:0] A_ACK_COALESCE = 14'h0012;
  localparam [13:0] A_CC_DECREASE = 14'h0013;
  localparam [13:0] A_CC_INTERVAL = 14'h0014;
  localparam [13:0] A_CC_INCREASE = 14'h0015;
  localparam [13:0] A_CC_SWEEP = 14'h0016;
  localparam [13:0] A_RNR_DELAY = 14'h0017;
  localparam [13:0] A_RETRY_LIMIT = 14'h0018;
  localparam [13:0] A_EVENT_VECTOR = 14'h0019;
  localparam [13:0] A_EVENT_STATUS = 14'h001A;
  localparam [13:0] A_EVENT_DATA = 14'h001B;
  localparam [13:0] A_STATS_CONTROL = 14'h001C;
  localparam [13:0] A_CMD_OPCODE = 14'h0070;
  localparam [13:0] A_CMD_STATUS = 14'h0071;
  localparam [13:0] A_SQ_DOORBELL = 14'h0400;
  localparam [13:0] A_RQ_DOORBELL = 14'h0401;
  localparam [13:0] A_CQ_DOORBELL = 14'h0402;

  localparam [15:0] CC_SWEEP_MIN = 16'd16;
  localparam [19:0] RNR_MIN = `VTR_RTO_MIN_TICKS;
  localparam [19:0] RNR_MAX = `VTR_RTO_MAX_TICKS;

  localparam [1:0] WS_IDLE = 2'd0;
  localparam [1:0] WS_DOORBELL = 2'd1;
  localparam [1:0] WS_RESP = 2'd2;

  localparam [1:0] RS_IDLE = 2'd0;
  localparam [1:0] RS_SELECT = 2'd1;
  localparam [1:0] RS_FORM = 2'd2;
  localparam [1:0] RS_RESP = 2'd3;

  localparam EVENT_W = 31;

  // ==========================================================================
  // REGISTERS
  // ==========================================================================

  reg                      enable_reg;
  reg  [             47:0] mac_reg;
  reg  [             31:0] ip4_reg;
  reg  [            127:0] ip6_reg;
  reg  [             15:0] udp_port_reg;
  reg  [              6:0] send_credit_reg;
  reg  [  `VTR_CREDIT_W-1:0] recv_credit_reg;
  reg  [              6:0] coalesce_reg;
  reg  [             15:0] cc_decrease_reg;
  reg  [             15:0] cc_interval_reg;
  reg  [             31:0] cc_increase_reg;
  reg  [             15:0] cc_sweep_reg;
  reg  [             19:0] rnr_delay_reg;
  reg  [              3:0] retry_limit_reg;
  reg                      event_enable_reg;
  reg  [              5:0] event_vector_reg;
  reg                      event_overflow_reg;
  reg  [             31:0] arg_reg            [0:23];
  reg  [             15:0] hold_reg;

  // Write channel
  reg  [              1:0] wr_state_reg;
  reg                      aw_held_reg;
  reg  [             13:0] aw_addr_reg;
  reg                      w_held_reg;
  reg  [             31:0] w_data_reg;
  reg  [              3:0] w_strb_reg;
  reg  [              1:0] bresp_reg;
  reg                      db_recv_reg;
  reg                      db_cq_reg;
  reg                      start_reg;
  reg                      init_refused_reg;
  reg                      clear_reg;
  reg                      doorbell_error_reg;

  // Read channel
  reg  [              1:0] rd_state_reg;
  reg  [             13:0] ar_addr_reg;
  reg  [             31:0] rd_word_reg;
  reg  [             31:0] rdata_reg;

  // Sequencer and event FIFO
  wire                     seq_busy;
  wire [              7:0] seq_opcode;
  wire [              7:0] seq_error;
  wire [         8*32-1:0] seq_results;
  wire [`VTR_CQ_COUNT-1:0] cq_table;
  wire                     seq_event_valid;
  wire [             31:0] seq_event_data;
  wire [        24*32-1:0] args_flat;
  wire                     fifo_in_ready;
  wire                     fifo_out_valid;
  wire [      EVENT_W-1:0] fifo_out_data;
  wire [              6:0] fifo_count;
  wire                     event_pop;

  // Stats read port
  wire                     stat_counter;
  wire [             23:0] stat_low;
  wire [             23:0] stat_high;
  wire                     stat_carry;
  wire [             31:0] stat_word;

  genvar word;
  generate
    for (word = 0; word < 24; word = word + 1) begin : g_args
      assign args_flat[32*word+:32] = arg_reg[word];
    end
  endgenerate

  // Argument words padded to 32, so every 5-bit read index names one
  wire [32*32-1:0] args_view = {{(8 * 32) {1'b0}}, args_flat};

  // ==========================================================================
  // WRITE CHANNEL
  // ==========================================================================

  // The sequencer sees the start one cycle after the opcode write, so busy
  // includes the start pulse.
  wire cmd_busy = seq_busy || start_reg;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire wr_exec = (wr_state_reg == WS_IDLE) && aw_held_reg && w_held_reg;
  wire wr_full = (w_strb_reg == 4'hF);
  wire wr_page_args = (aw_addr_reg[13:6] == 8'h01) && (aw_addr_reg[5:0] < 6'd24);
  wire db_fire = (m_wq_db_valid && m_wq_db_ready) || (m_cq_db_valid && m_cq_db_ready);
  wire [11:0] db_conn = w_data_reg[31:20];
  wire [`VTR_CQ_W-1:0] db_cq = w_data_reg[31:22];

  // A queue doorbell for the connection being created is refused until the
  // create completes, even once the work-queue fetch holds the connection.
  wire db_creating = seq_busy && (seq_opcode == 8'h01) && (db_conn == arg_reg[0][11:0]);

  assign s_axil_awready = !rst && (wr_state_reg == WS_IDLE) && !aw_held_reg;
  assign s_axil_wready  = !rst && (wr_state_reg == WS_IDLE) && !w_held_reg;
  assign s_axil_bvalid  = !rst && (wr_state_reg == WS_RESP);
  assign s_axil_bresp   = bresp_reg;

  // Clamped register values
  function [6:0] clamp_credit;
    input [6:0] value;
    input [6:0] high;
    begin
      if (value == 7'd0) clamp_credit = 7'd1;
      else if (value > high) clamp_credit = high;
      else clamp_credit = value;
    end
  endfunction

  wire [6:0] send_credit_clamped = clamp_credit(w_data_reg[6:0], 7'd64);
  wire [6:0] recv_credit_clamped = clamp_credit(w_data_reg[22:16], 7'd64);
  wire [6:0] coalesce_clamped = clamp_credit(w_data_reg[6:0], 7'd64);
  wire [15:0] sweep_clamped = (w_data_reg[15:0] < CC_SWEEP_MIN) ? CC_SWEEP_MIN : w_data_reg[15:0];
  wire [19:0] rnr_clamped = (w_data_reg[19:0] < RNR_MIN) ? RNR_MIN :
      (w_data_reg[19:0] > RNR_MAX) ? RNR_MAX : w_data_reg[19:0];

  integer arg_index;

  always @(posedge clk) begin
    if (rst) begin
      wr_state_reg       <= WS_IDLE;
      aw_held_reg        <= 1'b0;
      w_held_reg         <= 1'b0;
      bresp_reg          <= `VTR_RESP_OKAY;
      start_reg          <= 1'b0;
      init_refused_reg   <= 1'b0;
      clear_reg          <= 1'b0;
      doorbell_error_reg <= 1'b0;
      db_recv_reg        <= 1'b0;
      db_cq_reg          <= 1'b0;
      enable_reg         <= 1'b0;
      mac_reg            <= 48'd0;
      ip4_reg            <= 32'd0;
      ip6_reg            <= 128'd0;
      udp_port_reg       <= `VTR_UDP_PORT_DEFAULT;
      send_credit_reg    <= 7'd16;
      recv_credit_reg    <= 7'd8;
      coalesce_reg       <= 7'd8;
      cc_decrease_reg    <= 16'hC000;
      cc_interval_reg    <= 16'd50;
      cc_increase_reg    <= 32'h0000F5C3;
      cc_sweep_reg       <= 16'd64;
      rnr_delay_reg      <= 20'd64;
      retry_limit_reg    <= 4'd7;
      event_enable_reg   <= 1'b0;
      event_vector_reg   <= 6'd0;
      for (arg_index = 0; arg_index < 24; arg_index = arg_index + 1) begin
        arg_reg[arg_index] <= 32'd0;
      end
    end else begin
      start_reg          <= 1'b0;
      init_refused_reg   <= 1'b0;
      clear_reg          <= 1'b0;
      doorbell_error_reg <= 1'b0;

      if (aw_fire) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr[15:2];
      end
      if (w_fire) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end

      case (wr_state_reg)
        WS_IDLE: begin
          if (wr_exec) begin
            aw_held_reg  <= 1'b0;
            w_held_reg   <= 1'b0;
            bresp_reg    <= `VTR_RESP_OKAY;
            wr_state_reg <= WS_RESP;
            if (!wr_full) begin
              bresp_reg <= `VTR_RESP_SLVERR;
            end else if (wr_page_args) begin
              if (cmd_busy) begin
                bresp_reg <= `VTR_RESP_SLVERR;
              end else begin
                arg_reg[aw_addr_reg[4:0]] <= w_data_reg;
              end
            end else begin
              case (aw_addr_reg)
                A_CONTROL:       enable_reg <= w_data_reg[0];
                A_MAC_LO:        mac_reg[31:0] <= w_data_reg;
                A_MAC_HI:        mac_reg[47:32] <= w_data_reg[15:0];
                A_IP4:           ip4_reg <= w_data_reg;
                A_IP6_0:         ip6_reg[31:0] <= w_data_reg;
                A_IP6_1:         ip6_reg[63:32] <= w_data_reg;
                A_IP6_2:         ip6_reg[95:64] <= w_data_reg;
                A_IP6_3:         ip6_reg[127:96] <= w_data_reg;
                A_UDP_PORT:      udp_port_reg <= w_data_reg[15:0];
                A_DESC_CREDIT: begin
                  send_credit_reg <= send_credit_clamped;
                  recv_credit_reg <= recv_credit_clamped;
                end
                A_ACK_COALESCE:  coalesce_reg <= coalesce_clamped;
                A_CC_DECREASE:   cc_decrease_reg <= w_data_reg[15:0];
                A_CC_INTERVAL:   cc_interval_reg <= w_data_reg[15:0];
                A_CC_INCREASE:   cc_increase_reg <= w_data_reg;
                A_CC_SWEEP:      cc_sweep_reg <= sweep_clamped;
                A_RNR_DELAY:     rnr_delay_reg <= rnr_clamped;
                A_RETRY_LIMIT:   retry_limit_reg <= w_data_reg[3:0];
                A_EVENT_VECTOR: begin
                  event_enable_reg <= w_data_reg[31];
                  event_vector_reg <= w_data_reg[5:0];
                end
                A_STATS_CONTROL: clear_reg <= w_data_reg[0];
                A_CMD_OPCODE: begin
                  if (cmd_busy) begin
                    bresp_reg <= `VTR_RESP_SLVERR;
                  end else if (!init_done) begin
                    bresp_reg        <= `VTR_RESP_SLVERR;
                    init_refused_reg <= 1'b1;
                  end else begin
                    start_reg <= 1'b1;
                  end
                end
                A_SQ_DOORBELL, A_RQ_DOORBELL: begin
                  if (!init_done) begin
                    bresp_reg <= `VTR_RESP_SLVERR;
                  end else if (({1'b0, db_conn} >= CONN_COUNT) || db_creating) begin
                    doorbell_error_reg <= 1'b1;
                  end else begin
                    db_recv_reg  <= (aw_addr_reg == A_RQ_DOORBELL);
                    db_cq_reg    <= 1'b0;
                    wr_state_reg <= WS_DOORBELL;
                  end
                end
                A_CQ_DOORBELL: begin
                  if (!init_done) begin
                    bresp_reg <= `VTR_RESP_SLVERR;
                  end else if (!cq_table[db_cq]) begin
                    doorbell_error_reg <= 1'b1;
                  end else begin
                    db_cq_reg    <= 1'b1;
                    wr_state_reg <= WS_DOORBELL;
                  end
                end
                default: begin
                end
              endcase
            end
          end
        end
        WS_DOORBELL: begin
          if (db_fire) begin
            wr_state_reg <= WS_RESP;
          end
        end
        default: begin
          if (s_axil_bready) begin
            wr_state_reg <= WS_IDLE;
          end
        end
      endcase
    end
  end

  assign m_wq_db_valid = (wr_state_reg == WS_DOORBELL) && !db_cq_reg;
  assign m_wq_db_recv = db_recv_reg;
  assign m_wq_db_conn = w_data_reg[20+:CONN_W];
  assign m_wq_db_index = w_data_reg[15:0];
  assign m_cq_db_valid = (wr_state_reg == WS_DOORBELL) && db_cq_reg;
  assign m_cq_db_cq = db_cq;
  assign m_cq_db_index = w_data_reg[15:0];
  assign m_cq_db_arm = w_data_reg[20];

  // ==========================================================================
  // EVENT FIFO
  // ==========================================================================

  reg irq_pending_reg;
  wire event_push = seq_event_valid || s_cq_event_valid;
  wire [EVENT_W-1:0] event_in = seq_event_valid ? seq_event_data[EVENT_W-1:0] :
      {3'd2, s_cq_event_cause, 8'd0, 2'd0, s_cq_event_cq};

  // An event that finds the FIFO full is dropped and only sets the overflow
  // bit, so the CQ event port never waits on the FIFO.
  assign s_cq_event_ready = !rst && !seq_event_valid;

  vtr_fifo #(
      .WIDTH  (EVENT_W),
      .DEPTH  (64),
      .STORAGE("FLOP")
  ) u_events (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (event_push && fifo_in_ready),
      .s_ready    (fifo_in_ready),
      .s_data     (event_in),
      .m_valid    (fifo_out_valid),
      .m_ready    (event_pop),
      .m_data     (fifo_out_data),
      .count      (fifo_count),
      .almost_full()
  );

  always @(posedge clk) begin
    if (rst) begin
      event_overflow_reg <= 1'b0;
      irq_pending_reg    <= 1'b0;
    end else begin
      if (event_push && !fifo_in_ready) begin
        event_overflow_reg <= 1'b1;
      end else if (wr_exec && wr_full && (aw_addr_reg == A_EVENT_STATUS) && w_data_reg[31]) begin
        event_overflow_reg <= 1'b0;
      end
      if (event_push && fifo_in_ready && event_enable_reg) begin
        irq_pending_reg <= 1'b1;
      end else if (m_event_irq_ready) begin
        irq_pending_reg <= 1'b0;
      end
    end
  end

  assign m_event_irq_valid  = irq_pending_reg;
  assign m_event_irq_vector = event_vector_reg;

  // ==========================================================================
  // READ CHANNEL
  // ==========================================================================

  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire rd_stats = (ar_addr_reg[13:10] == 4'h2);
  wire rd_args = (ar_addr_reg[13:6] == 8'h01) && (ar_addr_reg[5:0] < 6'd24);
  wire rd_results = (ar_addr_reg[13:3] == 11'h00C);
  wire [23:0] stat_high_sum = stat_high + {23'd0, stat_carry};

  assign event_pop = (rd_state_reg == RS_SELECT) && (ar_addr_reg == A_EVENT_DATA) && fifo_out_valid;

  assign s_axil_arready = !rst && (rd_state_reg == RS_IDLE);
  assign s_axil_rvalid = !rst && (rd_state_reg == RS_RESP);
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = `VTR_RESP_OKAY;

  always @(posedge clk) begin
    if (rst) begin
      rd_state_reg <= RS_IDLE;
      hold_reg     <= 16'd0;
    end else begin
      case (rd_state_reg)
        RS_IDLE: begin
          if (ar_fire) begin
            ar_addr_reg  <= s_axil_araddr[15:2];
            rd_state_reg <= RS_SELECT;
          end
        end
        RS_SELECT: begin
          rd_state_reg <= RS_FORM;
        end
        RS_FORM: begin
          if (rd_stats && stat_counter) begin
            if (ar_addr_reg[0]) begin
              rdata_reg <= {16'd0, hold_reg};
            end else begin
              rdata_reg <= {stat_high_sum[7:0], stat_low};
              hold_reg  <= stat_high_sum[23:8];
            end
          end else if (rd_stats) begin
            rdata_reg <= stat_word;
          end else begin
            rdata_reg <= rd_word_reg;
          end
          rd_state_reg <= RS_RESP;
        end
        default: begin
          if (s_axil_rready) begin
            rd_state_reg <= RS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rd_state_reg == RS_SELECT) begin
      rd_word_reg <= 32'd0;
      if (rd_args) begin
        rd_word_reg <= args_view[32*ar_addr_reg[4:0]+:32];
      end else if (rd_results) begin
        rd_word_reg <= seq_results[32*ar_addr_reg[2:0]+:32];
      end else begin
        case (ar_addr_reg)
          A_ID:           rd_word_reg <= ID_VALUE;
          A_VERSION:      rd_word_reg <= VERSION_VALUE;
          A_PARAMS: begin
            rd_word_reg[12:0]  <= CONN_COUNT[12:0];
            rd_word_reg[19:16] <= GAP_RANGES[3:0];
            rd_word_reg[31:24] <= READ_TAGS[7:0];
          end
          A_CONTROL:      rd_word_reg <= {31'd0, enable_reg};
          A_STATUS:       rd_word_reg <= {29'd0, fifo_out_valid, cmd_busy, init_done};
          A_MAC_LO:       rd_word_reg <= mac_reg[31:0];
          A_MAC_HI:       rd_word_reg <= {16'd0, mac_reg[47:32]};
          A_IP4:          rd_word_reg <= ip4_reg;
          A_IP6_0:        rd_word_reg <= ip6_reg[31:0];
          A_IP6_1:        rd_word_reg <= ip6_reg[63:32];
          A_IP6_2:        rd_word_reg <= ip6_reg[95:64];
          A_IP6_3:        rd_word_reg <= ip6_reg[127:96];
          A_UDP_PORT:     rd_word_reg <= {16'd0, udp_port_reg};
          A_DESC_CREDIT:  rd_word_reg <= {9'd0, recv_credit_reg, 9'd0, send_credit_reg};
          A_ACK_COALESCE: rd_word_reg <= {25'd0, coalesce_reg};
          A_CC_DECREASE:  rd_word_reg <= {16'd0, cc_decrease_reg};
          A_CC_INTERVAL:  rd_word_reg <= {16'd0, cc_interval_reg};
          A_CC_INCREASE:  rd_word_reg <= cc_increase_reg;
          A_CC_SWEEP:     rd_word_reg <= {16'd0, cc_sweep_reg};
          A_RNR_DELAY:    rd_word_reg <= {12'd0, rnr_delay_reg};
          A_RETRY_LIMIT:  rd_word_reg <= {28'd0, retry_limit_reg};
          A_EVENT_VECTOR: rd_word_reg <= {event_enable_reg, 25'd0, event_vector_reg};
          A_EVENT_STATUS: rd_word_reg <= {event_overflow_reg, 24'd0, fifo_count};
          A_EVENT_DATA: begin
            if (fifo_out_valid) begin
              rd_word_reg <= {1'b1, fifo_out_data};
            end
          end
          A_CMD_STATUS:   rd_word_reg <= {cmd_busy, 15'd0, seq_opcode, seq_error};
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // SEQUENCER
  // ==========================================================================

  vtr_csr_seq #(
      .CONN_COUNT (CONN_COUNT),
      .READ_TAGS  (READ_TAGS),
      .ERROR_PORTS(ERROR_PORTS)
  ) u_seq (
      .clk                         (clk),
      .rst                         (rst),
      .units_init_done             (units_init_done),
      .init_done                   (init_done),
      .s_start_valid               (start_reg),
      .s_start_opcode              (w_data_reg[7:0]),
      .s_init_refused              (init_refused_reg),
      .args                        (args_flat),
      .cmd_busy                    (seq_busy),
      .cmd_opcode                  (seq_opcode),
      .cmd_error                   (seq_error),
      .cmd_results                 (seq_results),
      .cq_table                    (cq_table),
      .m_event_valid               (seq_event_valid),
      .m_event_data                (seq_event_data),
      .s_error_valid               (s_error_valid),
      .s_error_ready               (s_error_ready),
      .s_error_conn                (s_error_conn),
      .s_error_gen                 (s_error_gen),
      .s_error_status              (s_error_status),
      .m_error_done                (m_error_done),
      .m_ctx_req_valid             (m_ctx_req_valid),
      .m_ctx_req_ready             (m_ctx_req_ready),
      .m_ctx_req_op                (m_ctx_req_op),
      .m_ctx_req_rec               (m_ctx_req_rec),
      .m_ctx_req_conn              (m_ctx_req_conn),
      .m_ctx_req_gen               (m_ctx_req_gen),
      .m_ctx_req_data              (m_ctx_req_data),
      .s_ctx_rsp_valid             (s_ctx_rsp_valid),
      .s_ctx_rsp_ready             (s_ctx_rsp_ready),
      .s_ctx_rsp_data              (s_ctx_rsp_data),
      .s_ctx_rsp_mismatch          (s_ctx_rsp_mismatch),
      .m_hash_cmd_valid            (m_hash_cmd_valid),
      .m_hash_cmd_ready            (m_hash_cmd_ready),
      .m_hash_cmd_op               (m_hash_cmd_op),
      .m_hash_cmd_index            (m_hash_cmd_index),
      .m_hash_cmd_gen              (m_hash_cmd_gen),
      .m_hash_cmd_data             (m_hash_cmd_data),
      .s_hash_cmd_done_valid       (s_hash_cmd_done_valid),
      .s_hash_cmd_done_status      (s_hash_cmd_done_status),
      .m_gap_cmd_valid             (m_gap_cmd_valid),
      .m_gap_cmd_ready             (m_gap_cmd_ready),
      .m_gap_cmd_destroy           (m_gap_cmd_destroy),
      .m_gap_cmd_conn              (m_gap_cmd_conn),
      .m_gap_cmd_psn               (m_gap_cmd_psn),
      .m_gap_cmd_gen               (m_gap_cmd_gen),
      .m_timer_setup_valid         (m_timer_setup_valid),
      .m_timer_setup_ready         (m_timer_setup_ready),
      .m_timer_setup_conn          (m_timer_setup_conn),
      .m_timer_setup_destroy       (m_timer_setup_destroy),
      .m_timer_setup_modify        (m_timer_setup_modify),
      .m_timer_setup_rto           (m_timer_setup_rto),
      .m_gap_query_valid           (m_gap_query_valid),
      .m_gap_query_ready           (m_gap_query_ready),
      .m_gap_query_conn            (m_gap_query_conn),
      .s_gap_query_valid           (s_gap_query_valid),
      .s_gap_query_expected        (s_gap_query_expected),
      .m_timer_query_valid         (m_timer_query_valid),
      .m_timer_query_ready         (m_timer_query_ready),
      .m_timer_query_conn          (m_timer_query_conn),
      .s_timer_query_valid         (s_timer_query_valid),
      .s_timer_query_rto           (s_timer_query_rto),
      .m_wq_query_valid            (m_wq_query_valid),
      .m_wq_query_ready            (m_wq_query_ready),
      .m_wq_query_conn             (m_wq_query_conn),
      .s_wq_query_valid            (s_wq_query_valid),
      .s_wq_query_ready            (s_wq_query_ready),
      .s_wq_query_sq_done          (s_wq_query_sq_done),
      .s_wq_query_rq_done          (s_wq_query_rq_done),
      .m_pacer_clear_valid         (m_pacer_clear_valid),
      .m_pacer_clear_ready         (m_pacer_clear_ready),
      .m_pacer_clear_conn          (m_pacer_clear_conn),
      .m_pacer_rate_valid          (m_pacer_rate_valid),
      .m_pacer_rate_ready          (m_pacer_rate_ready),
      .m_pacer_rate_conn           (m_pacer_rate_conn),
      .m_pacer_rate_peak           (m_pacer_rate_peak),
      .m_pacer_rate_average        (m_pacer_rate_average),
      .m_pacer_rate_burst          (m_pacer_rate_burst),
      .m_cc_rate_valid             (m_cc_rate_valid),
      .m_cc_rate_ready             (m_cc_rate_ready),
      .m_cc_rate_conn              (m_cc_rate_conn),
      .m_cc_rate_peak              (m_cc_rate_peak),
      .m_cc_rate_gen               (m_cc_rate_gen),
      .tag_busy                    (tag_busy),
      .m_placement_cmd_valid       (m_placement_cmd_valid),
      .m_placement_cmd_ready       (m_placement_cmd_ready),
      .m_placement_cmd_op          (m_placement_cmd_op),
      .m_placement_cmd_index       (m_placement_cmd_index),
      .m_placement_cmd_gen         (m_placement_cmd_gen),
      .m_placement_cmd_data        (m_placement_cmd_data),
      .s_placement_cmd_done_valid  (s_placement_cmd_done_valid),
      .s_placement_cmd_done_status (s_placement_cmd_done_status),
      .m_wq_cmd_valid              (m_wq_cmd_valid),
      .m_wq_cmd_ready              (m_wq_cmd_ready),
      .m_wq_cmd_op                 (m_wq_cmd_op),
      .m_wq_cmd_index              (m_wq_cmd_index),
      .m_wq_cmd_gen                (m_wq_cmd_gen),
      .m_wq_cmd_data               (m_wq_cmd_data),
      .s_wq_cmd_done_valid         (s_wq_cmd_done_valid),
      .s_wq_cmd_done_status        (s_wq_cmd_done_status),
      .m_completion_cmd_valid      (m_completion_cmd_valid),
      .m_completion_cmd_ready      (m_completion_cmd_ready),
      .m_completion_cmd_op         (m_completion_cmd_op),
      .m_completion_cmd_index      (m_completion_cmd_index),
      .m_completion_cmd_gen        (m_completion_cmd_gen),
      .m_completion_cmd_data       (m_completion_cmd_data),
      .s_completion_cmd_done_valid (s_completion_cmd_done_valid),
      .s_completion_cmd_done_status(s_completion_cmd_done_status),
      .m_ack_cmd_valid             (m_ack_cmd_valid),
      .m_ack_cmd_ready             (m_ack_cmd_ready),
      .m_ack_cmd_op                (m_ack_cmd_op),
      .m_ack_cmd_index             (m_ack_cmd_index),
      .m_ack_cmd_gen               (m_ack_cmd_gen),
      .m_ack_cmd_data              (m_ack_cmd_data),
      .s_ack_cmd_done_valid        (s_ack_cmd_done_valid)
  );

  // ==========================================================================
  // STATISTICS
  // ==========================================================================

  // Doorbells refused by the units are counted with our own refusals, and a
  // connection error event with the retry cause is the retry limit's count.
  wire retry_exceeded_event = seq_event_valid &&
      (seq_event_data[27:20] == `VTR_ST_RETRY_EXCEEDED);

  wire [45:0] stat_inc_all = {
    2'd0,
    {wq_db_ignored && cq_db_ignored, wq_db_ignored ^ cq_db_ignored},
    stat_inc[41:20],
    {1'b0, retry_exceeded_event},
    stat_inc[17:0]
  };

  vtr_csr_stats u_stats (
      .clk           (clk),
      .rst           (rst),
      .clear         (clear_reg),
      .drop_valid    (stat_drop_valid),
      .drop_cause    (stat_drop_cause),
      .inc           (stat_inc_all),
      .tx_frame_valid(stat_tx_frame_valid),
      .tx_frame_bytes(stat_tx_frame_bytes),
      .rx_frame_valid(stat_rx_frame_valid),
      .rx_frame_bytes(stat_rx_frame_bytes),
      .doorbell_error(doorbell_error_reg),
      .conn_error    (seq_event_valid),
      .release_valid (stat_release_valid),
      .release_late  (stat_release_late),
      .port_valid    (stat_port_valid),
      .port_late     (stat_port_late),
      .rd_en         (rd_state_reg == RS_SELECT),
      .rd_addr       ({ar_addr_reg[9:0], 2'b00}),
      .rd_counter_reg(stat_counter),
      .rd_low_reg    (stat_low),
      .rd_high_reg   (stat_high),
      .rd_carry_reg  (stat_carry),
      .rd_word_reg   (stat_word)
  );

  // ==========================================================================
  // OUTPUTS
  // ==========================================================================

  assign cfg_enable = enable_reg;
  assign cfg_local_mac = mac_reg;
  assign cfg_local_ip4 = ip4_reg;
  assign cfg_local_ip6 = ip6_reg;
  assign cfg_udp_port = udp_port_reg;
  assign cfg_send_credit = send_credit_reg;
  assign cfg_recv_credit = recv_credit_reg;
  assign cfg_ack_coalesce = coalesce_reg;
  assign cfg_cc_decrease = cc_decrease_reg;
  assign cfg_cc_interval = cc_interval_reg;
  assign cfg_cc_increase = cc_increase_reg;
  assign cfg_cc_sweep = cc_sweep_reg;
  assign cfg_rnr_delay = rnr_delay_reg;
  assign cfg_retry_limit = retry_limit_reg;

endmodule
