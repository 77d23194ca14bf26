// Vettore-RNIC transport subsystem top level.
`include "vtr_defs.vh"

module vtr_top #(
    parameter CONN_COUNT = `VTR_CONN_MAX,        // power of two, 64 to 4,096
    parameter GAP_RANGES = `VTR_GAP_RANGES_MAX,  // 2 to 8
    parameter READ_TAGS  = `VTR_TAG_MAX,         // 32 to 128
    parameter READ_SLOTS = `VTR_READ_WORK_COUNT  // power of two, 2 to 1,024, smaller only in tests
) (
    input wire clk,
    input wire rst,

    // REGISTER PORT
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

    // HOST PORT
    output wire [`VTR_AXI_ID_W-1:0] m_axi_awid,
    output wire [             63:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [              3:0] m_axi_awqos,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [            511:0] m_axi_wdata,
    output wire [             63:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [`VTR_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    output wire [`VTR_AXI_ID_W-1:0] m_axi_arid,
    output wire [             63:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire [              3:0] m_axi_arqos,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [`VTR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [            511:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,

    // TRANSMIT STREAM
    output wire [`VTR_AXIS_DATA_W-1:0] m_axis_tx_tdata,
    output wire [`VTR_AXIS_KEEP_W-1:0] m_axis_tx_tkeep,
    output wire                        m_axis_tx_tlast,
    output wire                        m_axis_tx_tvalid,
    input  wire                        m_axis_tx_tready,

    // RECEIVE STREAM
    input  wire [`VTR_AXIS_DATA_W-1:0] s_axis_rx_tdata,
    input  wire [`VTR_AXIS_KEEP_W-1:0] s_axis_rx_tkeep,
    input  wire                        s_axis_rx_tlast,
    input  wire                        s_axis_rx_tuser,
    input  wire                        s_axis_rx_tvalid,
    output wire                        s_axis_rx_tready
);

  localparam CONN_W = $clog2(CONN_COUNT);
  localparam IDX_W = `VTR_CONN_IDX_W;
  localparam TICK_W = $clog2(`VTR_NEAR_SLOTS) + $clog2(`VTR_FAR_SLOTS);
  localparam INGRESS_BEATS = `VTR_INGRESS_BYTES / `VTR_BEAT_BYTES;
  localparam INGRESS_ADDR_W = $clog2(INGRESS_BEATS);
  localparam CQ_W = $clog2(`VTR_CQ_COUNT);
  localparam CLIENT_COUNT = 7;
  localparam WAKE_PORTS = 2;
  localparam ARM_W = CONN_W + 2;
  localparam FAULT_W = CONN_W + `VTR_GEN_W + `VTR_ST_W;
  localparam FAULT_DEPTH = 2;

  // Context store client numbers
  localparam CLIENT_CSR = 0;
  localparam CLIENT_RX = 1;
  localparam CLIENT_TX_DATA = 2;
  localparam CLIENT_TX_ACK = 3;
  localparam CLIENT_ACK_RESP = 4;
  localparam CLIENT_ACK_REQ = 5;
  localparam CLIENT_TX_SNAP = 6;

  // Statistics counters at 0x2100 fed by a unit pulse
  localparam STAT_COUNTERS = 23;
  localparam STAT_TX_FRAMES = 0;
  localparam STAT_TX_BYTES = 1;
  localparam STAT_TX_ACKS = 2;
  localparam STAT_TX_RETRANSMITS = 3;
  localparam STAT_RX_FRAMES = 4;
  localparam STAT_RX_BYTES = 5;
  localparam STAT_RX_ADMITTED = 6;
  localparam STAT_RX_ACKS = 7;
  localparam STAT_TIMEOUTS = 8;
  localparam STAT_RETRY_EXCEEDED = 9;
  localparam STAT_NAK_TX_RNR = 10;
  localparam STAT_NAK_TX_ACCESS = 11;
  localparam STAT_NAK_TX_INVALID = 12;
  localparam STAT_NAK_RX_RNR = 13;
  localparam STAT_NAK_RX_ACCESS = 14;
  localparam STAT_NAK_RX_INVALID = 15;
  localparam STAT_ECN_CE_RX = 16;
  localparam STAT_ECN_ECHO_RX = 17;
  localparam STAT_CC_DECREASES = 18;
  localparam STAT_HOST_ERRORS = 19;
  localparam STAT_CQ_OVERFLOWS = 20;
  localparam STAT_DOORBELL_ERRORS = 21;
  localparam STAT_CONN_ERRORS = 22;
  localparam [15:0] BEAT_BYTES = `VTR_BEAT_BYTES;

  // INITIALIZATION
  wire ctx_init_done;
  wire pacer_init_done;
  wire gap_init_done;
  wire timer_init_done;
  wire cc_init_done;
  wire host_init_done;
  wire tx_init_done;
  wire rx_init_done;
  wire placement_init_done;
  wire wq_init_done;
  wire completion_init_done;
  wire units_init_done;
  wire system_init_done;

  wire parser_rx_tvalid;
  wire parser_rx_tready;

  assign units_init_done = ctx_init_done && pacer_init_done && gap_init_done &&
      timer_init_done && cc_init_done && host_init_done && tx_init_done &&
      rx_init_done && placement_init_done && wq_init_done && completion_init_done;

  // Receive stream gate
  // The parser opens its stream when its own sweep ends, but the interface
  // keeps tready low until every unit is initialized, so both sides are held.
  assign parser_rx_tvalid = s_axis_rx_tvalid && system_init_done;
  assign s_axis_rx_tready = parser_rx_tready && system_init_done;

  // GLOBAL REGISTERS
  wire                                   cfg_enable;
  wire [                           47:0] cfg_local_mac;
  wire [                           31:0] cfg_local_ip4;
  wire [                          127:0] cfg_local_ip6;
  wire [                           15:0] cfg_udp_port;
  wire [                            6:0] cfg_send_credit;
  wire [              `VTR_CREDIT_W-1:0] cfg_recv_credit;
  wire [                            6:0] cfg_ack_coalesce;
  wire [                           15:0] cfg_cc_decrease;
  wire [                           15:0] cfg_cc_interval;
  wire [                `VTR_RATE_W-1:0] cfg_cc_increase;
  wire [                           15:0] cfg_cc_sweep;
  wire [                 `VTR_RTO_W-1:0] cfg_rnr_delay;
  wire [                            3:0] cfg_retry_limit;

  // CONTEXT STORE CLIENTS
  wire [               CLIENT_COUNT-1:0] ctx_req_valid;
  wire [               CLIENT_COUNT-1:0] ctx_req_ready;
  wire [ CLIENT_COUNT*`VTR_CTX_OP_W-1:0] ctx_req_op;
  wire [CLIENT_COUNT*`VTR_CTX_REC_W-1:0] ctx_req_rec;
  wire [        CLIENT_COUNT*CONN_W-1:0] ctx_req_conn;
  wire [    CLIENT_COUNT*`VTR_GEN_W-1:0] ctx_req_gen;
  wire [    CLIENT_COUNT*`VTR_CFG_W-1:0] ctx_req_data;
  wire [               CLIENT_COUNT-1:0] ctx_rsp_valid;
  wire [               CLIENT_COUNT-1:0] ctx_rsp_ready;
  wire [    CLIENT_COUNT*`VTR_CFG_W-1:0] ctx_rsp_data;
  wire [               CLIENT_COUNT-1:0] ctx_rsp_mismatch;
  wire [               CLIENT_COUNT-1:0] ctx_write_valid;
  wire [               CLIENT_COUNT-1:0] ctx_write_ready;
  wire [ CLIENT_COUNT*`VTR_CTX_OP_W-1:0] ctx_write_op;
  wire [CLIENT_COUNT*`VTR_CTX_REC_W-1:0] ctx_write_rec;
  wire [        CLIENT_COUNT*CONN_W-1:0] ctx_write_conn;
  wire [    CLIENT_COUNT*`VTR_CFG_W-1:0] ctx_write_data;
  wire [                      IDX_W-1:0] rx_ctx_conn_index;

  // The receive parser only reads snapshots, so its write data is zero.
  assign ctx_req_data[CLIENT_RX*`VTR_CFG_W+:`VTR_CFG_W] = {`VTR_CFG_W{1'b0}};
  assign ctx_req_conn[CLIENT_RX*CONN_W+:CONN_W] = rx_ctx_conn_index[CONN_W-1:0];

  // The builder's snapshot client asks only for snapshots.
  assign ctx_req_op[CLIENT_TX_SNAP*`VTR_CTX_OP_W+:`VTR_CTX_OP_W] = `VTR_CTX_OP_SNAPSHOT;
  assign ctx_req_gen[CLIENT_TX_SNAP*`VTR_GEN_W+:`VTR_GEN_W] = {`VTR_GEN_W{1'b0}};
  assign ctx_req_data[CLIENT_TX_SNAP*`VTR_CFG_W+:`VTR_CFG_W] = {`VTR_CFG_W{1'b0}};

  // Writeback ports
  // The register block, the receive parser and the builder's snapshot and ACK
  // clients hold one lock at a time or none, so they write back through
  // their request ports.
  wire [3:0] ctx_write_ready_unused = {
    ctx_write_ready[CLIENT_TX_ACK],
    ctx_write_ready[CLIENT_TX_SNAP],
    ctx_write_ready[CLIENT_RX],
    ctx_write_ready[CLIENT_CSR]
  };

  assign ctx_write_valid[CLIENT_CSR] = 1'b0;
  assign ctx_write_op[CLIENT_CSR*`VTR_CTX_OP_W+:`VTR_CTX_OP_W] = `VTR_CTX_OP_WRITEBACK;
  assign ctx_write_rec[CLIENT_CSR*`VTR_CTX_REC_W+:`VTR_CTX_REC_W] = `VTR_CTX_REC_REQ;
  assign ctx_write_conn[CLIENT_CSR*CONN_W+:CONN_W] = {CONN_W{1'b0}};
  assign ctx_write_data[CLIENT_CSR*`VTR_CFG_W+:`VTR_CFG_W] = {`VTR_CFG_W{1'b0}};

  assign ctx_write_valid[CLIENT_RX] = 1'b0;
  assign ctx_write_op[CLIENT_RX*`VTR_CTX_OP_W+:`VTR_CTX_OP_W] = `VTR_CTX_OP_WRITEBACK;
  assign ctx_write_rec[CLIENT_RX*`VTR_CTX_REC_W+:`VTR_CTX_REC_W] = `VTR_CTX_REC_REQ;
  assign ctx_write_conn[CLIENT_RX*CONN_W+:CONN_W] = {CONN_W{1'b0}};
  assign ctx_write_data[CLIENT_RX*`VTR_CFG_W+:`VTR_CFG_W] = {`VTR_CFG_W{1'b0}};

  assign ctx_write_valid[CLIENT_TX_SNAP] = 1'b0;
  assign ctx_write_op[CLIENT_TX_SNAP*`VTR_CTX_OP_W+:`VTR_CTX_OP_W] = `VTR_CTX_OP_WRITEBACK;
  assign ctx_write_rec[CLIENT_TX_SNAP*`VTR_CTX_REC_W+:`VTR_CTX_REC_W] = `VTR_CTX_REC_REQ;
  assign ctx_write_conn[CLIENT_TX_SNAP*CONN_W+:CONN_W] = {CONN_W{1'b0}};
  assign ctx_write_data[CLIENT_TX_SNAP*`VTR_CFG_W+:`VTR_CFG_W] = {`VTR_CFG_W{1'b0}};

  assign ctx_write_valid[CLIENT_TX_ACK] = 1'b0;
  assign ctx_write_op[CLIENT_TX_ACK*`VTR_CTX_OP_W+:`VTR_CTX_OP_W] = `VTR_CTX_OP_WRITEBACK;
  assign ctx_write_rec[CLIENT_TX_ACK*`VTR_CTX_REC_W+:`VTR_CTX_REC_W] = `VTR_CTX_REC_REQ;
  assign ctx_write_conn[CLIENT_TX_ACK*CONN_W+:CONN_W] = {CONN_W{1'b0}};
  assign ctx_write_data[CLIENT_TX_ACK*`VTR_CFG_W+:`VTR_CFG_W] = {`VTR_CFG_W{1'b0}};

  // UNIT COMMANDS
  wire                                 hash_cmd_valid;
  wire                                 hash_cmd_ready;
  wire    [                       1:0] hash_cmd_op;
  wire    [                 IDX_W-1:0] hash_cmd_index;
  wire    [            `VTR_GEN_W-1:0] hash_cmd_gen;
  wire    [       `VTR_CONN_NUM_W-1:0] hash_cmd_data;
  wire                                 hash_cmd_done_valid;
  wire    [                       1:0] hash_cmd_done_status;

  wire                                 gap_cmd_valid;
  wire                                 gap_cmd_ready;
  wire                                 gap_cmd_destroy;
  wire    [                CONN_W-1:0] gap_cmd_conn;
  wire    [            `VTR_PSN_W-1:0] gap_cmd_psn;
  wire    [            `VTR_GEN_W-1:0] gap_cmd_gen;
  wire    [            `VTR_GEN_W-1:0] cc_rate_gen;
  wire                                 verdict_stale;
  wire                                 verdict_barred;

  wire                                 timer_setup_valid;
  wire                                 timer_setup_ready;
  wire    [                CONN_W-1:0] timer_setup_conn;
  wire                                 timer_setup_destroy;
  wire                                 timer_setup_modify;
  wire    [            `VTR_RTO_W-1:0] timer_setup_rto;

  wire                                 gap_query_valid;
  wire                                 gap_query_ready;
  wire    [                CONN_W-1:0] gap_query_conn;
  wire                                 gap_answer_valid;
  wire    [            `VTR_PSN_W-1:0] gap_answer_expected;
  wire                                 timer_query_valid;
  wire                                 timer_query_ready;
  wire    [                CONN_W-1:0] timer_query_conn;
  wire                                 timer_answer_valid;
  wire    [            `VTR_RTO_W-1:0] timer_answer_rto;
  wire                                 wq_query_valid;
  wire                                 wq_query_ready;
  wire    [                CONN_W-1:0] wq_query_conn;
  wire                                 wq_answer_valid;
  wire                                 wq_answer_ready;
  wire    [        `VTR_MSG_SEQ_W-1:0] wq_answer_sq_done;
  wire    [        `VTR_MSG_SEQ_W-1:0] wq_answer_rq_done;

  wire                                 pacer_clear_valid;
  wire                                 pacer_clear_ready;
  wire    [                CONN_W-1:0] pacer_clear_conn;
  wire                                 pacer_rate_valid;
  wire                                 pacer_rate_ready;
  wire    [                CONN_W-1:0] pacer_rate_conn;
  wire    [           `VTR_RATE_W-1:0] pacer_rate_peak;
  wire    [           `VTR_RATE_W-1:0] pacer_rate_average;
  wire    [                      31:0] pacer_rate_burst;

  wire                                 cc_rate_valid;
  wire                                 cc_rate_ready;
  wire    [                CONN_W-1:0] cc_rate_conn;
  wire    [           `VTR_RATE_W-1:0] cc_rate_peak;

  wire                                 placement_cmd_valid;
  wire                                 placement_cmd_ready;
  wire    [                       1:0] placement_cmd_op;
  wire    [                 IDX_W-1:0] placement_cmd_index;
  wire    [            `VTR_GEN_W-1:0] placement_cmd_gen_unused;
  wire    [                     247:0] placement_cmd_data;
  wire                                 placement_cmd_done_valid;
  wire    [                       3:0] placement_cmd_done_status;

  wire                                 wq_cmd_valid;
  wire                                 wq_cmd_ready;
  wire    [                       1:0] wq_cmd_op;
  wire    [                 IDX_W-1:0] wq_cmd_index;
  wire    [            `VTR_GEN_W-1:0] wq_cmd_gen;
  wire    [                     155:0] wq_cmd_data;
  wire                                 wq_cmd_done_valid;
  wire    [                       1:0] wq_cmd_done_status;

  wire                                 completion_cmd_valid;
  wire                                 completion_cmd_ready;
  wire    [                       1:0] completion_cmd_op;
  wire    [                 IDX_W-1:0] completion_cmd_index;
  wire    [            `VTR_GEN_W-1:0] completion_cmd_gen_unused;
  wire    [                     127:0] completion_cmd_data;
  wire                                 completion_cmd_done_valid;
  wire    [                       7:0] completion_cmd_done_status;

  wire                                 ack_cmd_valid;
  wire                                 ack_cmd_ready;
  wire    [                       1:0] ack_cmd_op_unused;
  wire    [                 IDX_W-1:0] ack_cmd_index;
  wire    [            `VTR_GEN_W-1:0] ack_cmd_gen_unused;
  wire    [                      23:0] ack_cmd_data_unused;
  wire                                 ack_cmd_done;

  // DOORBELLS
  wire                                 wq_db_valid;
  wire                                 wq_db_ready;
  wire                                 wq_db_recv;
  wire    [                CONN_W-1:0] wq_db_conn;
  wire    [                      15:0] wq_db_index;
  wire                                 wq_db_ignored;
  wire                                 cq_db_valid;
  wire                                 cq_db_ready;
  wire    [             `VTR_CQ_W-1:0] cq_db_cq;
  wire    [                      15:0] cq_db_index;
  wire                                 cq_db_arm;
  wire                                 cq_db_ignored;

  // ERRORS AND EVENTS
  wire                                 wq_error_valid;
  wire                                 wq_error_ready;
  wire    [                CONN_W-1:0] wq_error_conn;
  wire    [            `VTR_GEN_W-1:0] wq_error_gen;
  wire    [             `VTR_ST_W-1:0] wq_error_status;
  wire                                 cq_event_valid;
  wire                                 cq_event_ready;
  wire    [             `VTR_CQ_W-1:0] cq_event_cq;
  wire    [                       7:0] cq_event_cause;
  wire                                 event_irq_valid;
  wire                                 event_irq_ready;
  wire    [         `VTR_VECTOR_W-1:0] event_irq_vector;

  // STATISTICS
  wire    [       2*STAT_COUNTERS-1:0] stat_inc;
  wire                                 rx_drop_valid;
  wire    [           `VTR_DROP_W-1:0] rx_drop_cause;
  wire                                 placement_drop_valid;
  wire    [           `VTR_DROP_W-1:0] placement_drop_cause;
  wire    [                       1:0] stat_drop_valid;
  wire    [         2*`VTR_DROP_W-1:0] stat_drop_cause;
  wire                                 cc_decrease_stat;
  wire                                 rx_frame_valid;
  wire    [                      16:0] rx_frame_bytes;
  wire                                 release_stat_valid;
  wire    [                CONN_W-1:0] release_stat_conn_unused;
  wire    [                      39:0] release_stat_ideal;
  wire    [                      15:0] release_stat_late;
  wire                                 tx_stat_port_valid;
  wire    [                      31:0] tx_stat_port_late;
  wire                                 tx_stat_retransmit;
  wire                                 tx_stat_ack;
  wire                                 cq_overflow;
  wire                                 tx_beat;
  reg     [                       6:0] tx_last_bytes;
  integer                              tx_lane;
  reg     [                      15:0] tx_frame_sum_reg;
  reg     [                      15:0] tx_frame_bytes_reg;
  reg                                  tx_frame_done_reg;
  wire                                 msix_error_unused;  // counted on m_axi
  wire                                 host_read_error;
  wire                                 host_write_error;
  wire                                 release_sent;
  wire                                 nak_merged_unused;

  // HOST PORT CLIENTS
  wire    [             READ_TAGS-1:0] tag_busy;

  wire                                 desc_ar_valid;
  wire                                 desc_ar_ready;
  wire    [                      63:0] desc_ar_addr;
  wire    [                       8:0] desc_ar_bytes;
  wire    [                       7:0] desc_ar_cookie;
  wire                                 desc_r_valid;
  wire                                 desc_r_ready;
  wire    [                       7:0] desc_r_cookie;
  wire    [                     511:0] desc_r_data;
  wire                                 desc_r_last;
  wire                                 desc_r_error;

  wire                                 pay_ar_valid;
  wire                                 pay_ar_ready;
  wire    [                      63:0] pay_ar_addr;
  wire    [                       8:0] pay_ar_bytes;
  wire    [                       7:0] pay_ar_cookie;
  wire                                 pay_r_valid;
  wire                                 pay_r_ready;
  wire    [                       7:0] pay_r_cookie;
  wire    [                     511:0] pay_r_data;
  wire                                 pay_r_last;
  wire                                 pay_r_error;

  wire                                 walk_ar_valid;
  wire                                 walk_ar_ready;
  wire    [                      63:0] walk_ar_addr;
  wire    [                       8:0] walk_ar_bytes;
  wire    [                       7:0] walk_ar_cookie;
  wire                                 walk_r_valid;
  wire                                 walk_r_ready;
  wire    [                       7:0] walk_r_cookie;
  wire    [                     511:0] walk_r_data;
  wire                                 walk_r_last;
  wire                                 walk_r_error;

  wire                                 place_aw_valid;
  wire                                 place_aw_ready;
  wire    [                      63:0] place_aw_addr;
  wire    [                       7:0] place_aw_len;
  wire                                 place_w_valid;
  wire                                 place_w_ready;
  wire    [                     511:0] place_w_data;
  wire    [                      63:0] place_w_strb;
  wire                                 place_w_last;
  wire                                 place_b_valid;
  wire                                 place_b_ready;
  wire                                 place_b_error;

  wire                                 cqe_aw_valid;
  wire                                 cqe_aw_ready;
  wire    [                      63:0] cqe_aw_addr;
  wire    [                       7:0] cqe_aw_len;
  wire                                 cqe_w_valid;
  wire                                 cqe_w_ready;
  wire    [                     511:0] cqe_w_data;
  wire    [                      63:0] cqe_w_strb;
  wire                                 cqe_w_last;
  wire                                 cqe_b_valid;
  wire                                 cqe_b_ready;
  wire                                 cqe_b_error;

  wire                                 msix_aw_valid;
  wire                                 msix_aw_ready;
  wire    [                      63:0] msix_aw_addr;
  wire    [                       7:0] msix_aw_len;
  wire                                 msix_w_valid;
  wire                                 msix_w_ready;
  wire    [                     511:0] msix_w_data;
  wire    [                      63:0] msix_w_strb;
  wire                                 msix_w_last;
  wire                                 msix_b_valid;
  wire                                 msix_b_ready;
  wire                                 msix_b_error;

  // RECEIVE PATH
  wire                                 hint_valid;
  wire                                 hint_ready;
  wire    [                 IDX_W-1:0] hint_conn_index;
  wire    [            `VTR_GEN_W-1:0] hint_gen;
  wire    [            `VTR_KEY_W-1:0] hint_key;
  wire    [           `VTR_ADDR_W-1:0] hint_vaddr;
  wire    [                      12:0] hint_len;

  wire                                 pkt_valid;
  wire                                 pkt_ready;
  wire    [                 IDX_W-1:0] pkt_conn_index;
  wire    [            `VTR_GEN_W-1:0] pkt_gen;
  wire    [            `VTR_OPC_W-1:0] pkt_opcode;
  wire    [                       7:0] pkt_flags;
  wire    [            `VTR_PSN_W-1:0] pkt_psn;
  wire    [         `VTR_MSG_ID_W-1:0] pkt_msg_id;
  wire    [            `VTR_LEN_W-1:0] pkt_offset;
  wire    [            `VTR_LEN_W-1:0] pkt_msg_len;
  wire    [            `VTR_KEY_W-1:0] pkt_key;
  wire    [           `VTR_ADDR_W-1:0] pkt_vaddr;
  wire                                 pkt_ecn_ce;
  wire    [                      12:0] pkt_payload_len;
  wire    [        INGRESS_ADDR_W-1:0] pkt_payload_beat;
  wire    [                       5:0] pkt_payload_byte;
  wire    [                       6:0] pkt_frame_beats;
  wire    [            `VTR_KEY_W-1:0] pkt_sink_key;
  wire    [           `VTR_ADDR_W-1:0] pkt_sink_vaddr;
  wire                                 pkt_read_unmatched;

  wire                                 ingress_rd_en;
  wire    [        INGRESS_ADDR_W-1:0] ingress_rd_addr;
  wire    [      `VTR_AXIS_DATA_W-1:0] ingress_rd_data;
  wire                                 ingress_free_valid;
  wire                                 ingress_free_ready;
  wire    [                       6:0] ingress_free_beats;

  wire                                 ack_in_valid;
  wire                                 ack_in_ready;
  wire    [                 IDX_W-1:0] ack_in_conn_index;
  wire    [            `VTR_GEN_W-1:0] ack_in_gen;
  wire    [            `VTR_PSN_W-1:0] ack_in_psn;
  wire    [            `VTR_SYN_W-1:0] ack_in_syndrome;
  wire    [                       7:0] ack_in_flags;
  wire    [            `VTR_PSN_W-1:0] ack_in_nak_psn;
  wire    [            `VTR_PSN_W-1:0] ack_in_sack_base;
  wire    [         `VTR_BITMAP_W-1:0] ack_in_sack_map;

  wire                                 lookup_valid;
  wire                                 lookup_ready;
  wire    [                CONN_W-1:0] lookup_conn;
  wire    [            `VTR_PSN_W-1:0] lookup_psn;
  wire    [            `VTR_GEN_W-1:0] lookup_gen;
  wire                                 verdict_valid;
  wire                                 verdict_ready;
  wire    [                CONN_W-1:0] verdict_conn_unused;
  wire    [            `VTR_PSN_W-1:0] verdict_psn_unused;
  wire    [        `VTR_VERDICT_W-1:0] verdict_code;
  wire    [            `VTR_PSN_W-1:0] verdict_expected;
  wire    [           `VTR_WINDOW-1:0] verdict_bitmap;
  wire                                 verdict_gap_opened;
  wire                                 verdict_gap_closed;
  wire                                 decide_valid;
  wire                                 decide_ready;
  wire                                 decide_commit;
  wire                                 decide_mark;

  wire                                 rdesc_valid;
  wire                                 rdesc_ready;
  wire    [                CONN_W-1:0] rdesc_conn;
  wire    [            `VTR_GEN_W-1:0] rdesc_gen;
  wire    [        `VTR_MSG_SEQ_W-1:0] rdesc_seq;
  wire                                 rdesc_rsp_valid;
  wire                                 rdesc_rsp_ready;
  wire                                 rdesc_rsp_hit;
  wire    [           `VTR_ADDR_W-1:0] rdesc_rsp_addr;
  wire    [            `VTR_KEY_W-1:0] rdesc_rsp_key;
  wire    [            `VTR_LEN_W-1:0] rdesc_rsp_length;

  wire                                 rslot_valid;
  wire                                 rslot_ready;
  wire    [                CONN_W-1:0] rslot_conn;
  wire    [            `VTR_GEN_W-1:0] rslot_gen;
  wire                                 rslot_expected;
  wire    [            `VTR_PSN_W-1:0] rslot_psn;
  wire    [         `VTR_MSG_ID_W-1:0] rslot_msg_id;
  wire    [            `VTR_KEY_W-1:0] rslot_key;
  wire    [           `VTR_ADDR_W-1:0] rslot_vaddr;
  wire    [            `VTR_LEN_W-1:0] rslot_len;
  wire    [            `VTR_KEY_W-1:0] rslot_sink_key;
  wire    [           `VTR_ADDR_W-1:0] rslot_sink_vaddr;
  wire                                 rslot_rsp_valid;
  wire                                 rslot_rsp_ready;
  wire                                 rslot_rsp_granted;
  wire    [                       9:0] rslot_rsp_slot;

  wire                                 nak_valid;
  wire                                 nak_ready;
  wire    [                CONN_W-1:0] nak_conn;
  wire    [            `VTR_GEN_W-1:0] nak_gen;
  wire    [            `VTR_PSN_W-1:0] nak_psn;
  wire    [            `VTR_SYN_W-1:0] nak_syndrome;
  wire                                 dup_ack_valid;
  wire                                 dup_ack_ready;
  wire    [                CONN_W-1:0] dup_ack_conn;
  wire    [            `VTR_GEN_W-1:0] dup_ack_gen;

  wire                                 placed_valid;
  wire                                 placed_ready;
  wire    [                CONN_W-1:0] placed_conn;
  wire    [            `VTR_GEN_W-1:0] placed_gen;
  wire    [            `VTR_PSN_W-1:0] placed_psn;
  wire    [            `VTR_OPC_W-1:0] placed_opcode;
  wire    [                       7:0] placed_flags;
  wire    [         `VTR_MSG_ID_W-1:0] placed_msg_id;
  wire    [            `VTR_LEN_W-1:0] placed_msg_len;
  wire                                 placed_ecn_ce;
  wire    [                       9:0] placed_rslot;
  wire    [            `VTR_PSN_W-1:0] placed_snapshot_psn;
  wire    [         `VTR_BITMAP_W-1:0] placed_snapshot_map;
  wire                                 placed_gap_changed;
  wire                                 placed_write_error;
  wire                                 pend_free;
  wire                                 pend_reserve;

  // ACK ENGINE TO WORK-QUEUE FETCH
  wire                                 rdesc_consume_valid;
  wire                                 rdesc_consume_ready;
  wire    [                CONN_W-1:0] rdesc_consume_conn;
  wire    [            `VTR_GEN_W-1:0] rdesc_consume_gen;
  wire    [        `VTR_MSG_SEQ_W-1:0] rdesc_consume_seq;
  wire    [            `VTR_LEN_W-1:0] rdesc_consume_byte_count;
  wire                                 rwork_activate_valid;
  wire                                 rwork_activate_ready;
  wire    [                CONN_W-1:0] rwork_activate_conn;
  wire    [            `VTR_GEN_W-1:0] rwork_activate_gen;
  wire    [                       9:0] rwork_activate_rslot;
  wire                                 sdesc_retire_valid;
  wire                                 sdesc_retire_ready;
  wire    [                CONN_W-1:0] sdesc_retire_conn;
  wire    [            `VTR_GEN_W-1:0] sdesc_retire_gen;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_retire_seq;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_retire_count;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_retire_reads;

  // FAULTS
  wire                                 tx_fault_valid;
  wire                                 tx_fault_ready;
  wire    [                CONN_W-1:0] tx_fault_conn;
  wire    [            `VTR_GEN_W-1:0] tx_fault_gen;
  wire    [        `VTR_MSG_SEQ_W-1:0] tx_fault_seq;
  wire    [             `VTR_ST_W-1:0] tx_fault_status;
  wire                                 ack_error_valid;
  wire                                 ack_error_ready;
  wire    [                CONN_W-1:0] ack_error_conn;
  wire    [            `VTR_GEN_W-1:0] ack_error_gen;
  wire    [             `VTR_ST_W-1:0] ack_error_status;
  wire                                 ack_fault_valid;
  wire                                 ack_fault_ready;
  wire                                 ack_flush_valid;
  wire                                 ack_flush_ready;
  wire                                 ack_stop_valid;
  wire                                 ack_stop_ready;
  wire    [                CONN_W-1:0] ack_fault_conn;
  wire    [            `VTR_GEN_W-1:0] ack_fault_gen;
  wire    [        `VTR_MSG_SEQ_W-1:0] ack_fault_seq;
  wire    [             `VTR_ST_W-1:0] ack_fault_status;
  wire                                 rx_fault_valid;
  wire                                 rx_fault_ready;
  wire    [                CONN_W-1:0] rx_fault_conn;
  wire    [            `VTR_GEN_W-1:0] rx_fault_gen;
  wire    [             `VTR_ST_W-1:0] rx_fault_status;
  wire                                 fault_space;
  wire                                 fault_flush_valid;
  wire                                 fault_flush_ready;
  wire    [                       1:0] fault_count_unused;
  wire                                 fault_full_unused;
  wire    [                       2:0] error_valid;
  wire    [                       2:0] error_ready;
  wire    [                       2:0] error_done_unused;
  wire    [              3*CONN_W-1:0] error_conn;
  wire    [          3*`VTR_GEN_W-1:0] error_gen;
  wire    [           3*`VTR_ST_W-1:0] error_status;

  // COMPLETIONS
  wire                                 cqe_valid;
  wire                                 cqe_ready;
  wire    [                CONN_W-1:0] cqe_conn;
  wire    [            `VTR_GEN_W-1:0] cqe_gen;
  wire    [             `VTR_CQ_W-1:0] cqe_cq;
  wire                                 cqe_recv;
  wire    [                       7:0] cqe_opcode;
  wire    [             `VTR_ST_W-1:0] cqe_status;
  wire    [                      63:0] cqe_wr_id;
  wire    [            `VTR_LEN_W-1:0] cqe_byte_count;
  wire    [        `VTR_MSG_SEQ_W-1:0] cqe_ring_index;
  wire    [                 IDX_W-1:0] cqe_conn_index;
  wire                                 scqe_ready;
  wire                                 rcqe_ready;

  // TRANSMIT PATH
  wire                                 release_valid;
  wire                                 release_ready;
  wire    [                CONN_W-1:0] release_conn;
  wire                                 report_valid;
  wire                                 report_ready;
  wire    [                CONN_W-1:0] report_conn;
  wire    [                      15:0] report_bytes;
  wire                                 report_more;
  wire    [                      15:0] report_late;

  wire    [            WAKE_PORTS-1:0] wake_valid;
  wire    [            WAKE_PORTS-1:0] wake_ready;
  wire    [     WAKE_PORTS*CONN_W-1:0] wake_conn;
  wire    [WAKE_PORTS*`VTR_WAKE_W-1:0] wake_cause;
  wire    [                      39:0] pacer_time_now;

  wire                                 cap_valid;
  wire                                 cap_ready;
  wire    [                CONN_W-1:0] cap_conn;
  wire    [           `VTR_RATE_W-1:0] cap_rate;
  wire                                 ecn_valid;
  wire                                 ecn_ready;
  wire    [                CONN_W-1:0] ecn_conn;
  wire    [            `VTR_GEN_W-1:0] ecn_gen;

  wire                                 sdesc_valid;
  wire                                 sdesc_ready;
  wire    [                CONN_W-1:0] sdesc_conn;
  wire    [            `VTR_GEN_W-1:0] sdesc_gen;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_seq;
  wire                                 sdesc_take;
  wire    [            `VTR_PSN_W-1:0] sdesc_first_psn;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_send_seq;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_read_seq;
  wire                                 sdesc_rsp_valid;
  wire                                 sdesc_rsp_ready;
  wire                                 sdesc_rsp_hit;
  wire                                 sdesc_rsp_read_response;
  wire    [                       7:0] sdesc_rsp_opcode;
  wire    [            `VTR_LEN_W-1:0] sdesc_rsp_length;
  wire    [           `VTR_ADDR_W-1:0] sdesc_rsp_laddr;
  wire    [            `VTR_KEY_W-1:0] sdesc_rsp_lkey;
  wire    [           `VTR_ADDR_W-1:0] sdesc_rsp_raddr;
  wire    [            `VTR_KEY_W-1:0] sdesc_rsp_rkey;
  wire    [        `VTR_MSG_SEQ_W-1:0] sdesc_rsp_msg_id;
  wire    [            `VTR_PSN_W-1:0] sdesc_rsp_first_psn;

  wire                                 txck_valid;
  wire                                 txck_ready;
  wire    [                CONN_W-1:0] txck_conn;
  wire    [            `VTR_GEN_W-1:0] txck_gen;
  wire    [            `VTR_KEY_W-1:0] txck_key;
  wire    [           `VTR_ADDR_W-1:0] txck_vaddr;
  wire    [                      12:0] txck_len;
  wire                                 txck_remote;
  wire                                 txck_rsp_valid;
  wire                                 txck_rsp_ready;
  wire                                 txck_rsp_ok;
  wire                                 txck_rsp_error;
  wire    [           `VTR_ADDR_W-1:0] txck_rsp_paddr;
  wire    [           `VTR_ADDR_W-1:0] txck_rsp_paddr_next;
  wire    [           `VTR_PAGE_W-1:0] txck_rsp_page;

  wire                                 ackreq_valid;
  wire                                 ackreq_ready;
  wire    [                CONN_W-1:0] ackreq_conn;
  wire    [            `VTR_GEN_W-1:0] ackreq_gen;
  wire    [            `VTR_SYN_W-1:0] ackreq_syndrome;
  wire    [            `VTR_PSN_W-1:0] ackreq_nak_psn;

  // TIMERS
  wire                                 tx_arm_valid;
  wire                                 tx_arm_ready;
  wire    [                CONN_W-1:0] tx_arm_conn;
  wire                                 tx_arm_take;
  wire                                 ack_arm_valid;
  wire                                 ack_arm_ready;
  wire    [                CONN_W-1:0] ack_arm_conn;
  wire                                 ack_arm_cancel;
  wire                                 ack_arm_reset_backoff;
  wire                                 arm_valid;
  wire                                 arm_ready;
  wire    [                 ARM_W-1:0] arm_data;

  wire                                 expiry_valid;
  wire                                 expiry_ready;
  wire    [                CONN_W-1:0] expiry_conn;
  wire    [      `VTR_ARM_COUNT_W-1:0] expiry_count_unused;
  wire                                 expiry_retry_exceeded;
  wire                                 expiry_probe;
  wire    [                TICK_W-1:0] expiry_deadline_unused;
  wire    [                TICK_W-1:0] tick_now;
  wire                                 fire_valid_unused;
  wire    [                TICK_W-1:0] fire_tick_unused;

  // REGISTER BLOCK
  vtr_csr #(
      .CONN_COUNT (CONN_COUNT),
      .GAP_RANGES (GAP_RANGES),
      .READ_TAGS  (READ_TAGS),
      .ERROR_PORTS(3)
  ) u_csr (
      .clk                         (clk),
      .rst                         (rst),
      .units_init_done             (units_init_done),
      .init_done                   (system_init_done),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_awprot               (s_axil_awprot),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_arprot               (s_axil_arprot),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
      .cfg_enable                  (cfg_enable),
      .cfg_local_mac               (cfg_local_mac),
      .cfg_local_ip4               (cfg_local_ip4),
      .cfg_local_ip6               (cfg_local_ip6),
      .cfg_udp_port                (cfg_udp_port),
      .cfg_send_credit             (cfg_send_credit),
      .cfg_recv_credit             (cfg_recv_credit),
      .cfg_ack_coalesce            (cfg_ack_coalesce),
      .cfg_cc_decrease             (cfg_cc_decrease),
      .cfg_cc_interval             (cfg_cc_interval),
      .cfg_cc_increase             (cfg_cc_increase),
      .cfg_cc_sweep                (cfg_cc_sweep),
      .cfg_rnr_delay               (cfg_rnr_delay),
      .cfg_retry_limit             (cfg_retry_limit),
      .m_ctx_req_valid             (ctx_req_valid[CLIENT_CSR]),
      .m_ctx_req_ready             (ctx_req_ready[CLIENT_CSR]),
      .m_ctx_req_op                (ctx_req_op[CLIENT_CSR*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_ctx_req_rec               (ctx_req_rec[CLIENT_CSR*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_ctx_req_conn              (ctx_req_conn[CLIENT_CSR*CONN_W+:CONN_W]),
      .m_ctx_req_gen               (ctx_req_gen[CLIENT_CSR*`VTR_GEN_W+:`VTR_GEN_W]),
      .m_ctx_req_data              (ctx_req_data[CLIENT_CSR*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_ctx_rsp_valid             (ctx_rsp_valid[CLIENT_CSR]),
      .s_ctx_rsp_ready             (ctx_rsp_ready[CLIENT_CSR]),
      .s_ctx_rsp_data              (ctx_rsp_data[CLIENT_CSR*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_ctx_rsp_mismatch          (ctx_rsp_mismatch[CLIENT_CSR]),
      .m_hash_cmd_valid            (hash_cmd_valid),
      .m_hash_cmd_ready            (hash_cmd_ready),
      .m_hash_cmd_op               (hash_cmd_op),
      .m_hash_cmd_index            (hash_cmd_index),
      .m_hash_cmd_gen              (hash_cmd_gen),
      .m_hash_cmd_data             (hash_cmd_data),
      .s_hash_cmd_done_valid       (hash_cmd_done_valid),
      .s_hash_cmd_done_status      (hash_cmd_done_status),
      .m_gap_cmd_valid             (gap_cmd_valid),
      .m_gap_cmd_ready             (gap_cmd_ready),
      .m_gap_cmd_destroy           (gap_cmd_destroy),
      .m_gap_cmd_conn              (gap_cmd_conn),
      .m_gap_cmd_psn               (gap_cmd_psn),
      .m_gap_cmd_gen               (gap_cmd_gen),
      .m_timer_setup_valid         (timer_setup_valid),
      .m_timer_setup_ready         (timer_setup_ready),
      .m_timer_setup_conn          (timer_setup_conn),
      .m_timer_setup_destroy       (timer_setup_destroy),
      .m_timer_setup_modify        (timer_setup_modify),
      .m_timer_setup_rto           (timer_setup_rto),
      .m_gap_query_valid           (gap_query_valid),
      .m_gap_query_ready           (gap_query_ready),
      .m_gap_query_conn            (gap_query_conn),
      .s_gap_query_valid           (gap_answer_valid),
      .s_gap_query_expected        (gap_answer_expected),
      .m_timer_query_valid         (timer_query_valid),
      .m_timer_query_ready         (timer_query_ready),
      .m_timer_query_conn          (timer_query_conn),
      .s_timer_query_valid         (timer_answer_valid),
      .s_timer_query_rto           (timer_answer_rto),
      .m_wq_query_valid            (wq_query_valid),
      .m_wq_query_ready            (wq_query_ready),
      .m_wq_query_conn             (wq_query_conn),
      .s_wq_query_valid            (wq_answer_valid),
      .s_wq_query_ready            (wq_answer_ready),
      .s_wq_query_sq_done          (wq_answer_sq_done),
      .s_wq_query_rq_done          (wq_answer_rq_done),
      .m_pacer_clear_valid         (pacer_clear_valid),
      .m_pacer_clear_ready         (pacer_clear_ready),
      .m_pacer_clear_conn          (pacer_clear_conn),
      .m_pacer_rate_valid          (pacer_rate_valid),
      .m_pacer_rate_ready          (pacer_rate_ready),
      .m_pacer_rate_conn           (pacer_rate_conn),
      .m_pacer_rate_peak           (pacer_rate_peak),
      .m_pacer_rate_average        (pacer_rate_average),
      .m_pacer_rate_burst          (pacer_rate_burst),
      .m_cc_rate_valid             (cc_rate_valid),
      .m_cc_rate_ready             (cc_rate_ready),
      .m_cc_rate_conn              (cc_rate_conn),
      .m_cc_rate_peak              (cc_rate_peak),
      .m_cc_rate_gen               (cc_rate_gen),
      .tag_busy                    (tag_busy),
      .m_placement_cmd_valid       (placement_cmd_valid),
      .m_placement_cmd_ready       (placement_cmd_ready),
      .m_placement_cmd_op          (placement_cmd_op),
      .m_placement_cmd_index       (placement_cmd_index),
      .m_placement_cmd_gen         (placement_cmd_gen_unused),
      .m_placement_cmd_data        (placement_cmd_data),
      .s_placement_cmd_done_valid  (placement_cmd_done_valid),
      .s_placement_cmd_done_status (placement_cmd_done_status),
      .m_wq_cmd_valid              (wq_cmd_valid),
      .m_wq_cmd_ready              (wq_cmd_ready),
      .m_wq_cmd_op                 (wq_cmd_op),
      .m_wq_cmd_index              (wq_cmd_index),
      .m_wq_cmd_gen                (wq_cmd_gen),
      .m_wq_cmd_data               (wq_cmd_data),
      .s_wq_cmd_done_valid         (wq_cmd_done_valid),
      .s_wq_cmd_done_status        ({2'b00, wq_cmd_done_status}),
      .m_completion_cmd_valid      (completion_cmd_valid),
      .m_completion_cmd_ready      (completion_cmd_ready),
      .m_completion_cmd_op         (completion_cmd_op),
      .m_completion_cmd_index      (completion_cmd_index),
      .m_completion_cmd_gen        (completion_cmd_gen_unused),
      .m_completion_cmd_data       (completion_cmd_data),
      .s_completion_cmd_done_valid (completion_cmd_done_valid),
      .s_completion_cmd_done_status(completion_cmd_done_status),
      .m_ack_cmd_valid             (ack_cmd_valid),
      .m_ack_cmd_ready             (ack_cmd_ready),
      .m_ack_cmd_op                (ack_cmd_op_unused),
      .m_ack_cmd_index             (ack_cmd_index),
      .m_ack_cmd_gen               (ack_cmd_gen_unused),
      .m_ack_cmd_data              (ack_cmd_data_unused),
      .s_ack_cmd_done_valid        (ack_cmd_done),
      .m_wq_db_valid               (wq_db_valid),
      .m_wq_db_ready               (wq_db_ready),
      .m_wq_db_recv                (wq_db_recv),
      .m_wq_db_conn                (wq_db_conn),
      .m_wq_db_index               (wq_db_index),
      .m_cq_db_valid               (cq_db_valid),
      .m_cq_db_ready               (cq_db_ready),
      .m_cq_db_cq                  (cq_db_cq),
      .m_cq_db_index               (cq_db_index),
      .m_cq_db_arm                 (cq_db_arm),
      .wq_db_ignored               (wq_db_ignored),
      .cq_db_ignored               (cq_db_ignored),
      .s_error_valid               (error_valid),
      .s_error_ready               (error_ready),
      .s_error_conn                (error_conn),
      .s_error_gen                 (error_gen),
      .s_error_status              (error_status),
      .m_error_done                (error_done_unused),
      .s_cq_event_valid            (cq_event_valid),
      .s_cq_event_ready            (cq_event_ready),
      .s_cq_event_cq               (cq_event_cq),
      .s_cq_event_cause            (cq_event_cause),
      .m_event_irq_valid           (event_irq_valid),
      .m_event_irq_ready           (event_irq_ready),
      .m_event_irq_vector          (event_irq_vector),
      .stat_drop_valid             (stat_drop_valid),
      .stat_drop_cause             (stat_drop_cause),
      .stat_inc                    (stat_inc),
      .stat_tx_frame_valid         (tx_frame_done_reg),
      .stat_tx_frame_bytes         (tx_frame_bytes_reg),
      .stat_rx_frame_valid         (rx_frame_valid),
      .stat_rx_frame_bytes         (rx_frame_bytes),
      .stat_release_valid          (release_sent),
      .stat_release_late           (report_late),
      .stat_port_valid             (tx_stat_port_valid),
      .stat_port_late              (tx_stat_port_late)
  );

  // ERROR REPORTS
  // The work-queue fetch and the ACK engine report connection errors of their
  // own. A transmit fault goes to the work-queue fetch for the flush and,
  // through a small queue, to the register block for the state and the event,
  // so it is taken only when both can take it.
  assign fault_flush_valid = tx_fault_valid && fault_space;
  assign tx_fault_ready = fault_flush_ready && fault_space;

  vtr_fifo #(
      .WIDTH  (FAULT_W),
      .DEPTH  (FAULT_DEPTH),
      .STORAGE("FLOP")
  ) u_tx_fault_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (tx_fault_valid && fault_flush_ready),
      .s_ready    (fault_space),
      .s_data     ({tx_fault_conn, tx_fault_gen, tx_fault_status}),
      .m_valid    (error_valid[2]),
      .m_ready    (error_ready[2]),
      .m_data     ({error_conn[2*CONN_W+:CONN_W],
                    error_gen[2*`VTR_GEN_W+:`VTR_GEN_W],
                    error_status[2*`VTR_ST_W+:`VTR_ST_W]}),
      .count      (fault_count_unused),
      .almost_full(fault_full_unused)
  );

  // A fault of the ACK engine goes to the work-queue fetch, which flushes the
  // messages, and to the builder, which drops the packets already written
  // back. It is taken only when both can take it, so no flushed message can
  // still be sent.
  assign ack_flush_valid = ack_fault_valid && ack_stop_ready;
  assign ack_stop_valid = ack_fault_valid && ack_flush_ready;
  assign ack_fault_ready = ack_flush_ready && ack_stop_ready;

  // A receive fault reaches the builder's stop table the same way
  wire ack_rfault_valid;
  wire ack_rfault_ready;
  wire rx_stop_valid;
  wire rx_stop_ready;

  assign rx_fault_valid = ack_rfault_valid && rx_stop_ready;
  assign rx_stop_valid = ack_rfault_valid && rx_fault_ready;
  assign ack_rfault_ready = rx_fault_ready && rx_stop_ready;

  // Every state the register block writes other than READY stops the
  // connection's queued frames: a move to error, a destroy and an error report.
  wire csr_state_stop;

  assign csr_state_stop = ctx_req_valid[CLIENT_CSR] && ctx_req_ready[CLIENT_CSR] &&
      (ctx_req_op[CLIENT_CSR*`VTR_CTX_OP_W+:`VTR_CTX_OP_W] == `VTR_CTX_OP_WRITEBACK) &&
      (ctx_req_rec[CLIENT_CSR*`VTR_CTX_REC_W+:`VTR_CTX_REC_W] == `VTR_CTX_REC_CFG) &&
      (ctx_req_data[CLIENT_CSR*`VTR_CFG_W+`VTR_CS_W-1-:`VTR_CS_W] != `VTR_CS_READY);

  assign error_valid[0] = wq_error_valid;
  assign wq_error_ready = error_ready[0];
  assign error_conn[0+:CONN_W] = wq_error_conn;
  assign error_gen[0+:`VTR_GEN_W] = wq_error_gen;
  assign error_status[0+:`VTR_ST_W] = wq_error_status;

  assign error_valid[1] = ack_error_valid;
  assign ack_error_ready = error_ready[1];
  assign error_conn[CONN_W+:CONN_W] = ack_error_conn;
  assign error_gen[`VTR_GEN_W+:`VTR_GEN_W] = ack_error_gen;
  assign error_status[`VTR_ST_W+:`VTR_ST_W] = ack_error_status;

  // Statistics increments
  // Each counter takes the pulse of the unit that sees its event. A NAK is
  // never merged with another request, so every NAK request is one NAK frame.
  // Every admitted packet leaves placement as exactly one placed event, so CE
  // marks are counted there.
  wire ack_in_take = ack_in_valid && ack_in_ready;
  wire nak_in_take = ack_in_take && (ack_in_syndrome != `VTR_SYN_OK);
  wire nak_out_take = ackreq_valid && ackreq_ready && (ackreq_syndrome != `VTR_SYN_OK);

  assign stat_inc[2*STAT_TX_FRAMES+:2] = 2'd0;  // counted from the frame port
  assign stat_inc[2*STAT_TX_BYTES+:2] = 2'd0;
  assign stat_inc[2*STAT_TX_ACKS+:2] = {1'b0, tx_stat_ack};
  assign stat_inc[2*STAT_TX_RETRANSMITS+:2] = {1'b0, tx_stat_retransmit};
  assign stat_inc[2*STAT_RX_FRAMES+:2] = 2'd0;
  assign stat_inc[2*STAT_RX_BYTES+:2] = 2'd0;
  assign stat_inc[2*STAT_RX_ADMITTED+:2] = {1'b0, decide_valid && decide_ready && decide_commit};
  assign stat_inc[2*STAT_RX_ACKS+:2] = {1'b0, ack_in_take};
  assign stat_inc[2*STAT_TIMEOUTS+:2] = {1'b0, expiry_valid && expiry_ready && !expiry_probe};
  assign stat_inc[2*STAT_RETRY_EXCEEDED+:2] = 2'd0;  // counted in the register block
  assign stat_inc[2*STAT_NAK_TX_RNR+:2] = {1'b0, nak_out_take && (ackreq_syndrome == `VTR_SYN_RNR)};
  assign stat_inc[2*STAT_NAK_TX_ACCESS+:2] = {
    1'b0, nak_out_take && (ackreq_syndrome == `VTR_SYN_ACCESS)
  };
  assign stat_inc[2*STAT_NAK_TX_INVALID+:2] = {
    1'b0, nak_out_take && (ackreq_syndrome == `VTR_SYN_INVALID)
  };
  assign stat_inc[2*STAT_NAK_RX_RNR+:2] = {1'b0, nak_in_take && (ack_in_syndrome == `VTR_SYN_RNR)};
  assign stat_inc[2*STAT_NAK_RX_ACCESS+:2] = {
    1'b0, nak_in_take && (ack_in_syndrome == `VTR_SYN_ACCESS)
  };
  assign stat_inc[2*STAT_NAK_RX_INVALID+:2] = {
    1'b0, nak_in_take && (ack_in_syndrome == `VTR_SYN_INVALID)
  };
  assign stat_inc[2*STAT_ECN_CE_RX+:2] = {1'b0, placed_valid && placed_ready && placed_ecn_ce};
  assign stat_inc[2*STAT_ECN_ECHO_RX+:2] = {1'b0, ack_in_take && ack_in_flags[`VTR_FLAG_ECN_ECHO]};
  assign stat_inc[2*STAT_CC_DECREASES+:2] = {1'b0, cc_decrease_stat};
  assign stat_inc[2*STAT_HOST_ERRORS+:2] = {1'b0, host_read_error} + {1'b0, host_write_error};
  assign stat_inc[2*STAT_CQ_OVERFLOWS+:2] = {1'b0, cq_overflow};
  assign stat_inc[2*STAT_DOORBELL_ERRORS+:2] = 2'd0;  // counted in the register block
  assign stat_inc[2*STAT_CONN_ERRORS+:2] = 2'd0;  // counted in the register block

  // Host errors, one per R or B transfer with SLVERR or DECERR
  assign host_read_error = m_axi_rvalid && m_axi_rready && m_axi_rresp[1];
  assign host_write_error = m_axi_bvalid && m_axi_bready && m_axi_bresp[1];

  // A release answered by a report of zero bytes sent nothing
  assign release_sent = report_valid && report_ready && (report_bytes != 16'd0);

  // Transmit frame bytes
  assign tx_beat = m_axis_tx_tvalid && m_axis_tx_tready;

  // Every beat but the last is full, and the last beat's keep is contiguous
  // from byte 0, so its count is one past its highest kept byte.
  always @* begin
    tx_last_bytes = 7'd0;
    for (tx_lane = 0; tx_lane < `VTR_AXIS_KEEP_W; tx_lane = tx_lane + 1) begin
      if (m_axis_tx_tkeep[tx_lane]) tx_last_bytes = tx_lane[6:0] + 7'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tx_frame_bytes_reg <= 16'd0;
      tx_frame_sum_reg   <= 16'd0;
      tx_frame_done_reg  <= 1'b0;
    end else begin
      tx_frame_done_reg <= tx_beat && m_axis_tx_tlast;
      if (tx_beat) begin
        if (m_axis_tx_tlast) begin
          tx_frame_sum_reg   <= 16'd0;
          tx_frame_bytes_reg <= tx_frame_sum_reg + {9'd0, tx_last_bytes};
        end else begin
          tx_frame_sum_reg <= tx_frame_sum_reg + BEAT_BYTES;
        end
      end
    end
  end

  // Receive drops
  // Both drop sources go straight to the register block, which counts two
  // drops in one cycle, so no drop waits and none is lost.
  assign stat_drop_valid = {placement_drop_valid, rx_drop_valid};
  assign stat_drop_cause = {placement_drop_cause, rx_drop_cause};

  // CONTEXT STORE
  vtr_ctx_store #(
      .CONN_COUNT  (CONN_COUNT),
      .CLIENT_COUNT(CLIENT_COUNT)
  ) u_ctx_store (
      .clk           (clk),
      .rst           (rst),
      .init_done     (ctx_init_done),
      .s_req_valid   (ctx_req_valid),
      .s_req_ready   (ctx_req_ready),
      .s_req_op      (ctx_req_op),
      .s_req_rec     (ctx_req_rec),
      .s_req_conn    (ctx_req_conn),
      .s_req_gen     (ctx_req_gen),
      .s_req_data    (ctx_req_data),
      .s_write_valid (ctx_write_valid),
      .s_write_ready (ctx_write_ready),
      .s_write_op    (ctx_write_op),
      .s_write_rec   (ctx_write_rec),
      .s_write_conn  (ctx_write_conn),
      .s_write_data  (ctx_write_data),
      .m_rsp_valid   (ctx_rsp_valid),
      .m_rsp_ready   (ctx_rsp_ready),
      .m_rsp_data    (ctx_rsp_data),
      .m_rsp_mismatch(ctx_rsp_mismatch)
  );

  // HOST PORT
  vtr_host_port #(
      .READ_TAGS(READ_TAGS)
  ) u_host_port (
      .clk             (clk),
      .rst             (rst),
      .init_done       (host_init_done),
      .tag_busy        (tag_busy),
      .s_desc_ar_valid (desc_ar_valid),
      .s_desc_ar_ready (desc_ar_ready),
      .s_desc_ar_addr  (desc_ar_addr),
      .s_desc_ar_bytes (desc_ar_bytes),
      .s_desc_ar_cookie(desc_ar_cookie),
      .m_desc_r_valid  (desc_r_valid),
      .m_desc_r_ready  (desc_r_ready),
      .m_desc_r_cookie (desc_r_cookie),
      .m_desc_r_data   (desc_r_data),
      .m_desc_r_last   (desc_r_last),
      .m_desc_r_error  (desc_r_error),
      .s_pay_ar_valid  (pay_ar_valid),
      .s_pay_ar_ready  (pay_ar_ready),
      .s_pay_ar_addr   (pay_ar_addr),
      .s_pay_ar_bytes  (pay_ar_bytes),
      .s_pay_ar_cookie (pay_ar_cookie),
      .m_pay_r_valid   (pay_r_valid),
      .m_pay_r_ready   (pay_r_ready),
      .m_pay_r_cookie  (pay_r_cookie),
      .m_pay_r_data    (pay_r_data),
      .m_pay_r_last    (pay_r_last),
      .m_pay_r_error   (pay_r_error),
      .s_walk_ar_valid (walk_ar_valid),
      .s_walk_ar_ready (walk_ar_ready),
      .s_walk_ar_addr  (walk_ar_addr),
      .s_walk_ar_bytes (walk_ar_bytes),
      .s_walk_ar_cookie(walk_ar_cookie),
      .m_walk_r_valid  (walk_r_valid),
      .m_walk_r_ready  (walk_r_ready),
      .m_walk_r_cookie (walk_r_cookie),
      .m_walk_r_data   (walk_r_data),
      .m_walk_r_last   (walk_r_last),
      .m_walk_r_error  (walk_r_error),
      .s_place_aw_valid(place_aw_valid),
      .s_place_aw_ready(place_aw_ready),
      .s_place_aw_addr (place_aw_addr),
      .s_place_aw_len  (place_aw_len),
      .s_place_w_valid (place_w_valid),
      .s_place_w_ready (place_w_ready),
      .s_place_w_data  (place_w_data),
      .s_place_w_strb  (place_w_strb),
      .s_place_w_last  (place_w_last),
      .m_place_b_valid (place_b_valid),
      .m_place_b_ready (place_b_ready),
      .m_place_b_error (place_b_error),
      .s_cqe_aw_valid  (cqe_aw_valid),
      .s_cqe_aw_ready  (cqe_aw_ready),
      .s_cqe_aw_addr   (cqe_aw_addr),
      .s_cqe_aw_len    (cqe_aw_len),
      .s_cqe_w_valid   (cqe_w_valid),
      .s_cqe_w_ready   (cqe_w_ready),
      .s_cqe_w_data    (cqe_w_data),
      .s_cqe_w_strb    (cqe_w_strb),
      .s_cqe_w_last    (cqe_w_last),
      .m_cqe_b_valid   (cqe_b_valid),
      .m_cqe_b_ready   (cqe_b_ready),
      .m_cqe_b_error   (cqe_b_error),
      .s_msix_aw_valid (msix_aw_valid),
      .s_msix_aw_ready (msix_aw_ready),
      .s_msix_aw_addr  (msix_aw_addr),
      .s_msix_aw_len   (msix_aw_len),
      .s_msix_w_valid  (msix_w_valid),
      .s_msix_w_ready  (msix_w_ready),
      .s_msix_w_data   (msix_w_data),
      .s_msix_w_strb   (msix_w_strb),
      .s_msix_w_last   (msix_w_last),
      .m_msix_b_valid  (msix_b_valid),
      .m_msix_b_ready  (msix_b_ready),
      .m_msix_b_error  (msix_b_error),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // RECEIVE PARSER
  vtr_rx_parser #(
      .CONN_COUNT(CONN_COUNT)
  ) u_rx_parser (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (rx_init_done),
      .s_axis_rx_tdata     (s_axis_rx_tdata),
      .s_axis_rx_tkeep     (s_axis_rx_tkeep),
      .s_axis_rx_tlast     (s_axis_rx_tlast),
      .s_axis_rx_tuser     (s_axis_rx_tuser),
      .s_axis_rx_tvalid    (parser_rx_tvalid),
      .s_axis_rx_tready    (parser_rx_tready),
      .cfg_enable          (cfg_enable),
      .cfg_local_mac       (cfg_local_mac),
      .cfg_local_ip4       (cfg_local_ip4),
      .cfg_local_ip6       (cfg_local_ip6),
      .cfg_udp_port        (cfg_udp_port),
      .s_cmd_valid         (hash_cmd_valid),
      .s_cmd_ready         (hash_cmd_ready),
      .s_cmd_op            (hash_cmd_op),
      .s_cmd_index         (hash_cmd_index),
      .s_cmd_gen           (hash_cmd_gen),
      .s_cmd_data          (hash_cmd_data),
      .m_cmd_done_valid    (hash_cmd_done_valid),
      .m_cmd_status        (hash_cmd_done_status),
      .m_ctx_req_valid     (ctx_req_valid[CLIENT_RX]),
      .m_ctx_req_ready     (ctx_req_ready[CLIENT_RX]),
      .m_ctx_req_op        (ctx_req_op[CLIENT_RX*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_ctx_req_rec       (ctx_req_rec[CLIENT_RX*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_ctx_req_conn      (rx_ctx_conn_index),
      .m_ctx_req_gen       (ctx_req_gen[CLIENT_RX*`VTR_GEN_W+:`VTR_GEN_W]),
      .s_ctx_rsp_valid     (ctx_rsp_valid[CLIENT_RX]),
      .s_ctx_rsp_ready     (ctx_rsp_ready[CLIENT_RX]),
      .s_ctx_rsp_data      (ctx_rsp_data[CLIENT_RX*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_ctx_rsp_mismatch  (ctx_rsp_mismatch[CLIENT_RX]),
      .m_xlat_hint_valid   (hint_valid),
      .m_xlat_hint_ready   (hint_ready),
      .m_xlat_hint_conn    (hint_conn_index),
      .m_xlat_hint_gen     (hint_gen),
      .m_xlat_hint_key     (hint_key),
      .m_xlat_hint_vaddr   (hint_vaddr),
      .m_xlat_hint_len     (hint_len),
      .m_pkt_valid         (pkt_valid),
      .m_pkt_ready         (pkt_ready),
      .m_pkt_conn          (pkt_conn_index),
      .m_pkt_gen           (pkt_gen),
      .m_pkt_opcode        (pkt_opcode),
      .m_pkt_flags         (pkt_flags),
      .m_pkt_psn           (pkt_psn),
      .m_pkt_msg_id        (pkt_msg_id),
      .m_pkt_offset        (pkt_offset),
      .m_pkt_msg_len       (pkt_msg_len),
      .m_pkt_key           (pkt_key),
      .m_pkt_vaddr         (pkt_vaddr),
      .m_pkt_ecn_ce        (pkt_ecn_ce),
      .m_pkt_payload_len   (pkt_payload_len),
      .m_pkt_payload_beat  (pkt_payload_beat),
      .m_pkt_payload_byte  (pkt_payload_byte),
      .m_pkt_frame_beats   (pkt_frame_beats),
      .m_pkt_sink_key      (pkt_sink_key),
      .m_pkt_sink_vaddr    (pkt_sink_vaddr),
      .m_pkt_read_unmatched(pkt_read_unmatched),
      .m_ack_in_valid      (ack_in_valid),
      .m_ack_in_ready      (ack_in_ready),
      .m_ack_in_conn       (ack_in_conn_index),
      .m_ack_in_gen        (ack_in_gen),
      .m_ack_in_psn        (ack_in_psn),
      .m_ack_in_syndrome   (ack_in_syndrome),
      .m_ack_in_flags      (ack_in_flags),
      .m_ack_in_nak_psn    (ack_in_nak_psn),
      .m_ack_in_sack_base  (ack_in_sack_base),
      .m_ack_in_sack_map   (ack_in_sack_map),
      .ingress_rd_en       (ingress_rd_en),
      .ingress_rd_addr     (ingress_rd_addr),
      .ingress_rd_data     (ingress_rd_data),
      .s_ingress_free_valid(ingress_free_valid),
      .s_ingress_free_ready(ingress_free_ready),
      .s_ingress_free_beats(ingress_free_beats),
      .m_drop_valid        (rx_drop_valid),
      .m_drop_cause        (rx_drop_cause),
      .m_rx_frame_valid    (rx_frame_valid),
      .m_rx_frame_bytes    (rx_frame_bytes)
  );

  // PLACEMENT
  vtr_placement #(
      .CONN_COUNT(CONN_COUNT)
  ) u_placement (
      .clk                  (clk),
      .rst                  (rst),
      .init_done            (placement_init_done),
      .s_cmd_valid          (placement_cmd_valid),
      .s_cmd_ready          (placement_cmd_ready),
      .s_cmd_op             (placement_cmd_op),
      .s_cmd_conn           (placement_cmd_index[CONN_W-1:0]),
      .s_cmd_region         (placement_cmd_index[`VTR_REGION_W-1:0]),
      .s_cmd_rights         (placement_cmd_data[243:240]),
      .s_cmd_page           (placement_cmd_data[245:244]),
      .s_cmd_key            (placement_cmd_data[223:192]),
      .s_cmd_pd             (placement_cmd_data[239:224]),
      .s_cmd_base           (placement_cmd_data[63:0]),
      .s_cmd_length         (placement_cmd_data[127:64]),
      .s_cmd_table          (placement_cmd_data[191:128]),
      .s_cmd_mtu            (placement_cmd_data[247:246]),
      .m_cmd_done_valid     (placement_cmd_done_valid),
      .m_cmd_status         (placement_cmd_done_status),
      .s_xlat_hint_valid    (hint_valid),
      .s_xlat_hint_ready    (hint_ready),
      .s_xlat_hint_conn     (hint_conn_index[CONN_W-1:0]),
      .s_xlat_hint_gen      (hint_gen),
      .s_xlat_hint_key      (hint_key),
      .s_xlat_hint_vaddr    (hint_vaddr),
      .s_xlat_hint_len      (hint_len),
      .s_pkt_valid          (pkt_valid),
      .s_pkt_ready          (pkt_ready),
      .s_pkt_conn           (pkt_conn_index[CONN_W-1:0]),
      .s_pkt_gen            (pkt_gen),
      .s_pkt_opcode         (pkt_opcode),
      .s_pkt_flags          (pkt_flags),
      .s_pkt_psn            (pkt_psn),
      .s_pkt_msg_id         (pkt_msg_id),
      .s_pkt_offset         (pkt_offset),
      .s_pkt_msg_len        (pkt_msg_len),
      .s_pkt_key            (pkt_key),
      .s_pkt_vaddr          (pkt_vaddr),
      .s_pkt_ecn_ce         (pkt_ecn_ce),
      .s_pkt_payload_len    (pkt_payload_len),
      .s_pkt_payload_beat   (pkt_payload_beat),
      .s_pkt_payload_byte   (pkt_payload_byte),
      .s_pkt_frame_beats    (pkt_frame_beats),
      .s_pkt_sink_key       (pkt_sink_key),
      .s_pkt_sink_vaddr     (pkt_sink_vaddr),
      .s_pkt_read_unmatched (pkt_read_unmatched),
      .ingress_rd_en        (ingress_rd_en),
      .ingress_rd_addr      (ingress_rd_addr),
      .ingress_rd_data      (ingress_rd_data),
      .m_ingress_free_valid (ingress_free_valid),
      .m_ingress_free_ready (ingress_free_ready),
      .m_ingress_free_beats (ingress_free_beats),
      .m_lookup_valid       (lookup_valid),
      .m_lookup_ready       (lookup_ready),
      .m_lookup_conn        (lookup_conn),
      .m_lookup_psn         (lookup_psn),
      .m_lookup_gen         (lookup_gen),
      .s_verdict_valid      (verdict_valid),
      .s_verdict_ready      (verdict_ready),
      .s_verdict_code       (verdict_code),
      .s_verdict_expected   (verdict_expected),
      .s_verdict_bitmap     (verdict_bitmap),
      .s_verdict_gap_opened (verdict_gap_opened),
      .s_verdict_gap_closed (verdict_gap_closed),
      .s_verdict_stale      (verdict_stale),
      .s_verdict_barred     (verdict_barred),
      .m_decide_valid       (decide_valid),
      .m_decide_ready       (decide_ready),
      .m_decide_commit      (decide_commit),
      .m_decide_mark        (decide_mark),
      .m_rdesc_valid        (rdesc_valid),
      .m_rdesc_ready        (rdesc_ready),
      .m_rdesc_conn         (rdesc_conn),
      .m_rdesc_gen          (rdesc_gen),
      .m_rdesc_seq          (rdesc_seq),
      .s_rdesc_valid        (rdesc_rsp_valid),
      .s_rdesc_ready        (rdesc_rsp_ready),
      .s_rdesc_hit          (rdesc_rsp_hit),
      .s_rdesc_addr         (rdesc_rsp_addr),
      .s_rdesc_key          (rdesc_rsp_key),
      .s_rdesc_length       (rdesc_rsp_length),
      .m_rslot_valid        (rslot_valid),
      .m_rslot_ready        (rslot_ready),
      .m_rslot_conn         (rslot_conn),
      .m_rslot_gen          (rslot_gen),
      .m_rslot_expected     (rslot_expected),
      .m_rslot_psn          (rslot_psn),
      .m_rslot_msg_id       (rslot_msg_id),
      .m_rslot_key          (rslot_key),
      .m_rslot_vaddr        (rslot_vaddr),
      .m_rslot_len          (rslot_len),
      .m_rslot_sink_key     (rslot_sink_key),
      .m_rslot_sink_vaddr   (rslot_sink_vaddr),
      .s_rslot_valid        (rslot_rsp_valid),
      .s_rslot_ready        (rslot_rsp_ready),
      .s_rslot_granted      (rslot_rsp_granted),
      .s_rslot_slot         (rslot_rsp_slot),
      .m_nak_valid          (nak_valid),
      .m_nak_ready          (nak_ready),
      .m_nak_conn           (nak_conn),
      .m_nak_gen            (nak_gen),
      .m_nak_psn            (nak_psn),
      .m_nak_syndrome       (nak_syndrome),
      .m_dup_ack_valid      (dup_ack_valid),
      .m_dup_ack_ready      (dup_ack_ready),
      .m_dup_ack_conn       (dup_ack_conn),
      .m_dup_ack_gen        (dup_ack_gen),
      .m_placed_valid       (placed_valid),
      .m_placed_ready       (placed_ready),
      .m_placed_conn        (placed_conn),
      .m_placed_gen         (placed_gen),
      .m_placed_psn         (placed_psn),
      .m_placed_opcode      (placed_opcode),
      .m_placed_flags       (placed_flags),
      .m_placed_msg_id      (placed_msg_id),
      .m_placed_msg_len     (placed_msg_len),
      .m_placed_ecn_ce      (placed_ecn_ce),
      .m_placed_rslot       (placed_rslot),
      .m_placed_snapshot_psn(placed_snapshot_psn),
      .m_placed_snapshot_map(placed_snapshot_map),
      .m_placed_gap_changed (placed_gap_changed),
      .m_placed_write_error (placed_write_error),
      .pend_free            (pend_free),
      .pend_reserve         (pend_reserve),
      .m_drop_valid         (placement_drop_valid),
      .m_drop_cause         (placement_drop_cause),
      .s_txck_valid         (txck_valid),
      .s_txck_ready         (txck_ready),
      .s_txck_conn          (txck_conn),
      .s_txck_gen           (txck_gen),
      .s_txck_key           (txck_key),
      .s_txck_vaddr         (txck_vaddr),
      .s_txck_len           (txck_len),
      .s_txck_remote        (txck_remote),
      .m_txck_valid         (txck_rsp_valid),
      .m_txck_ready         (txck_rsp_ready),
      .m_txck_ok            (txck_rsp_ok),
      .m_txck_error         (txck_rsp_error),
      .m_txck_paddr         (txck_rsp_paddr),
      .m_txck_paddr_next    (txck_rsp_paddr_next),
      .m_txck_page          (txck_rsp_page),
      .m_walk_ar_valid      (walk_ar_valid),
      .m_walk_ar_ready      (walk_ar_ready),
      .m_walk_ar_addr       (walk_ar_addr),
      .m_walk_ar_bytes      (walk_ar_bytes),
      .m_walk_ar_cookie     (walk_ar_cookie),
      .s_walk_r_valid       (walk_r_valid),
      .s_walk_r_ready       (walk_r_ready),
      .s_walk_r_cookie      (walk_r_cookie),
      .s_walk_r_data        (walk_r_data),
      .s_walk_r_last        (walk_r_last),
      .s_walk_r_error       (walk_r_error),
      .m_place_aw_valid     (place_aw_valid),
      .m_place_aw_ready     (place_aw_ready),
      .m_place_aw_addr      (place_aw_addr),
      .m_place_aw_len       (place_aw_len),
      .m_place_w_valid      (place_w_valid),
      .m_place_w_ready      (place_w_ready),
      .m_place_w_data       (place_w_data),
      .m_place_w_strb       (place_w_strb),
      .m_place_w_last       (place_w_last),
      .s_place_b_valid      (place_b_valid),
      .s_place_b_ready      (place_b_ready),
      .s_place_b_error      (place_b_error)
  );

  // GAP TRACKER
  vtr_gap_tracker #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES)
  ) u_gap_tracker (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (gap_init_done),
      .s_lookup_valid      (lookup_valid),
      .s_lookup_ready      (lookup_ready),
      .s_lookup_conn       (lookup_conn),
      .s_lookup_psn        (lookup_psn),
      .s_lookup_gen        (lookup_gen),
      .m_verdict_valid     (verdict_valid),
      .m_verdict_ready     (verdict_ready),
      .m_verdict_conn      (verdict_conn_unused),
      .m_verdict_psn       (verdict_psn_unused),
      .m_verdict_code      (verdict_code),
      .m_verdict_expected  (verdict_expected),
      .m_verdict_bitmap    (verdict_bitmap),
      .m_verdict_gap_opened(verdict_gap_opened),
      .m_verdict_gap_closed(verdict_gap_closed),
      .m_verdict_stale     (verdict_stale),
      .m_verdict_barred    (verdict_barred),
      .s_decide_valid      (decide_valid),
      .s_decide_ready      (decide_ready),
      .s_decide_commit     (decide_commit),
      .s_decide_mark       (decide_mark),
      .s_cmd_valid         (gap_cmd_valid),
      .s_cmd_ready         (gap_cmd_ready),
      .s_cmd_destroy       (gap_cmd_destroy),
      .s_cmd_conn          (gap_cmd_conn),
      .s_cmd_psn           (gap_cmd_psn),
      .s_cmd_gen           (gap_cmd_gen),
      .s_query_valid       (gap_query_valid),
      .s_query_ready       (gap_query_ready),
      .s_query_conn        (gap_query_conn),
      .m_query_valid       (gap_answer_valid),
      .m_query_expected    (gap_answer_expected)
  );

  // WORK-QUEUE FETCH
  vtr_wq_fetch #(
      .CONN_COUNT(CONN_COUNT),
      .READ_SLOTS(READ_SLOTS)
  ) u_wq_fetch (
      .clk                       (clk),
      .rst                       (rst),
      .init_done                 (wq_init_done),
      .cfg_send_credit           (cfg_send_credit),
      .cfg_recv_credit           (cfg_recv_credit),
      .s_cmd_valid               (wq_cmd_valid),
      .s_cmd_ready               (wq_cmd_ready),
      .s_cmd_op                  (wq_cmd_op),
      .s_cmd_conn                (wq_cmd_index[CONN_W-1:0]),
      .s_cmd_gen                 (wq_cmd_gen),
      .s_cmd_sq_base             (wq_cmd_data[63:0]),
      .s_cmd_sq_log              (wq_cmd_data[131:128]),
      .s_cmd_rq_base             (wq_cmd_data[127:64]),
      .s_cmd_rq_log              (wq_cmd_data[135:132]),
      .s_cmd_send_cq             (wq_cmd_data[145:136]),
      .s_cmd_recv_cq             (wq_cmd_data[155:146]),
      .m_cmd_done_valid          (wq_cmd_done_valid),
      .m_cmd_done_status         (wq_cmd_done_status),
      .s_db_valid                (wq_db_valid),
      .s_db_ready                (wq_db_ready),
      .s_db_recv                 (wq_db_recv),
      .s_db_conn                 (wq_db_conn),
      .s_db_index                (wq_db_index),
      .db_ignored                (wq_db_ignored),
      .m_desc_ar_valid           (desc_ar_valid),
      .m_desc_ar_ready           (desc_ar_ready),
      .m_desc_ar_addr            (desc_ar_addr),
      .m_desc_ar_bytes           (desc_ar_bytes),
      .m_desc_ar_cookie          (desc_ar_cookie),
      .s_desc_r_valid            (desc_r_valid),
      .s_desc_r_ready            (desc_r_ready),
      .s_desc_r_cookie           (desc_r_cookie),
      .s_desc_r_data             (desc_r_data),
      .s_desc_r_last             (desc_r_last),
      .s_desc_r_error            (desc_r_error),
      .m_wake_valid              (wake_valid[0]),
      .m_wake_ready              (wake_ready[0]),
      .m_wake_conn               (wake_conn[0+:CONN_W]),
      .m_wake_cause              (wake_cause[0+:`VTR_WAKE_W]),
      .s_sdesc_valid             (sdesc_valid),
      .s_sdesc_ready             (sdesc_ready),
      .s_sdesc_conn              (sdesc_conn),
      .s_sdesc_gen               (sdesc_gen),
      .s_sdesc_seq               (sdesc_seq),
      .s_sdesc_take              (sdesc_take),
      .s_sdesc_first_psn         (sdesc_first_psn),
      .s_sdesc_send_seq          (sdesc_send_seq),
      .s_sdesc_read_seq          (sdesc_read_seq),
      .m_sdesc_valid             (sdesc_rsp_valid),
      .m_sdesc_ready             (sdesc_rsp_ready),
      .m_sdesc_hit               (sdesc_rsp_hit),
      .m_sdesc_read_response     (sdesc_rsp_read_response),
      .m_sdesc_opcode            (sdesc_rsp_opcode),
      .m_sdesc_length            (sdesc_rsp_length),
      .m_sdesc_laddr             (sdesc_rsp_laddr),
      .m_sdesc_lkey              (sdesc_rsp_lkey),
      .m_sdesc_raddr             (sdesc_rsp_raddr),
      .m_sdesc_rkey              (sdesc_rsp_rkey),
      .m_sdesc_msg_id            (sdesc_rsp_msg_id),
      .m_sdesc_first_psn         (sdesc_rsp_first_psn),
      .s_rdesc_valid             (rdesc_valid),
      .s_rdesc_ready             (rdesc_ready),
      .s_rdesc_conn              (rdesc_conn),
      .s_rdesc_gen               (rdesc_gen),
      .s_rdesc_seq               (rdesc_seq),
      .m_rdesc_valid             (rdesc_rsp_valid),
      .m_rdesc_ready             (rdesc_rsp_ready),
      .m_rdesc_hit               (rdesc_rsp_hit),
      .m_rdesc_addr              (rdesc_rsp_addr),
      .m_rdesc_key               (rdesc_rsp_key),
      .m_rdesc_length            (rdesc_rsp_length),
      .s_rslot_valid             (rslot_valid),
      .s_rslot_ready             (rslot_ready),
      .s_rslot_conn              (rslot_conn),
      .s_rslot_gen               (rslot_gen),
      .s_rslot_expected          (rslot_expected),
      .s_rslot_psn               (rslot_psn),
      .s_rslot_msg_id            (rslot_msg_id),
      .s_rslot_key               (rslot_key),
      .s_rslot_vaddr             (rslot_vaddr),
      .s_rslot_len               (rslot_len),
      .s_rslot_sink_key          (rslot_sink_key),
      .s_rslot_sink_vaddr        (rslot_sink_vaddr),
      .m_rslot_valid             (rslot_rsp_valid),
      .m_rslot_ready             (rslot_rsp_ready),
      .m_rslot_granted           (rslot_rsp_granted),
      .m_rslot_slot              (rslot_rsp_slot),
      .s_rdesc_consume_valid     (rdesc_consume_valid),
      .s_rdesc_consume_ready     (rdesc_consume_ready),
      .s_rdesc_consume_conn      (rdesc_consume_conn),
      .s_rdesc_consume_gen       (rdesc_consume_gen),
      .s_rdesc_consume_seq       (rdesc_consume_seq),
      .s_rdesc_consume_byte_count(rdesc_consume_byte_count),
      .s_rwork_activate_valid    (rwork_activate_valid),
      .s_rwork_activate_ready    (rwork_activate_ready),
      .s_rwork_activate_conn     (rwork_activate_conn),
      .s_rwork_activate_gen      (rwork_activate_gen),
      .s_rwork_activate_rslot    (rwork_activate_rslot),
      .s_sdesc_retire_valid      (sdesc_retire_valid),
      .s_sdesc_retire_ready      (sdesc_retire_ready),
      .s_sdesc_retire_conn       (sdesc_retire_conn),
      .s_sdesc_retire_gen        (sdesc_retire_gen),
      .s_sdesc_retire_seq        (sdesc_retire_seq),
      .s_sdesc_retire_count      (sdesc_retire_count),
      .s_sdesc_retire_reads      (sdesc_retire_reads),
      .s_tx_fault_valid          (fault_flush_valid),
      .s_tx_fault_ready          (fault_flush_ready),
      .s_tx_fault_conn           (tx_fault_conn),
      .s_tx_fault_gen            (tx_fault_gen),
      .s_tx_fault_seq            (tx_fault_seq),
      .s_tx_fault_status         (tx_fault_status),
      .s_ack_fault_valid         (ack_flush_valid),
      .s_ack_fault_ready         (ack_flush_ready),
      .s_ack_fault_conn          (ack_fault_conn),
      .s_ack_fault_gen           (ack_fault_gen),
      .s_ack_fault_seq           (ack_fault_seq),
      .s_ack_fault_status        (ack_fault_status),
      .s_rx_fault_valid          (rx_fault_valid),
      .s_rx_fault_ready          (rx_fault_ready),
      .s_rx_fault_conn           (rx_fault_conn),
      .s_rx_fault_gen            (rx_fault_gen),
      .s_rx_fault_status         (rx_fault_status),
      .m_cqe_valid               (cqe_valid),
      .m_cqe_ready               (cqe_ready),
      .m_cqe_conn                (cqe_conn),
      .m_cqe_gen                 (cqe_gen),
      .m_cqe_cq                  (cqe_cq),
      .m_cqe_recv                (cqe_recv),
      .m_cqe_opcode              (cqe_opcode),
      .m_cqe_status              (cqe_status),
      .m_cqe_wr_id               (cqe_wr_id),
      .m_cqe_byte_count          (cqe_byte_count),
      .m_cqe_ring_index          (cqe_ring_index),
      .m_error_valid             (wq_error_valid),
      .m_error_ready             (wq_error_ready),
      .m_error_conn              (wq_error_conn),
      .m_error_gen               (wq_error_gen),
      .m_error_status            (wq_error_status),
      .s_query_valid             (wq_query_valid),
      .s_query_ready             (wq_query_ready),
      .s_query_conn              (wq_query_conn),
      .m_query_valid             (wq_answer_valid),
      .m_query_ready             (wq_answer_ready),
      .m_query_sq_done           (wq_answer_sq_done),
      .m_query_rq_done           (wq_answer_rq_done)
  );

  // CQE split by queue
  assign cqe_ready = cqe_recv ? rcqe_ready : scqe_ready;

  generate
    if (CONN_W < IDX_W) begin : g_cqe_conn_pad
      assign cqe_conn_index = {{(IDX_W - CONN_W) {1'b0}}, cqe_conn};
    end else begin : g_cqe_conn_full
      assign cqe_conn_index = cqe_conn;
    end
  endgenerate

  // COMPLETION UNIT
  vtr_completion u_completion (
      .clk                (clk),
      .rst                (rst),
      .init_done          (completion_init_done),
      .s_cmd_valid        (completion_cmd_valid),
      .s_cmd_ready        (completion_cmd_ready),
      .s_cmd_op           (completion_cmd_op),
      .s_cmd_index        (completion_cmd_index[CQ_W-1:0]),
      .s_cmd_data         (completion_cmd_data),
      .m_cmd_done_valid   (completion_cmd_done_valid),
      .m_cmd_done_status  (completion_cmd_done_status),
      .s_cqdb_valid       (cq_db_valid),
      .s_cqdb_ready       (cq_db_ready),
      .s_cqdb_cq          (cq_db_cq),
      .s_cqdb_consumer    (cq_db_index),
      .s_cqdb_arm         (cq_db_arm),
      .s_scqe_valid       (cqe_valid && !cqe_recv),
      .s_scqe_ready       (scqe_ready),
      .s_scqe_conn        (cqe_conn_index),
      .s_scqe_gen         (cqe_gen),
      .s_scqe_cq          (cqe_cq),
      .s_scqe_wr_id       (cqe_wr_id),
      .s_scqe_byte_count  (cqe_byte_count),
      .s_scqe_index       (cqe_ring_index),
      .s_scqe_opcode      (cqe_opcode),
      .s_scqe_status      (cqe_status),
      .s_rcqe_valid       (cqe_valid && cqe_recv),
      .s_rcqe_ready       (rcqe_ready),
      .s_rcqe_conn        (cqe_conn_index),
      .s_rcqe_gen         (cqe_gen),
      .s_rcqe_cq          (cqe_cq),
      .s_rcqe_wr_id       (cqe_wr_id),
      .s_rcqe_byte_count  (cqe_byte_count),
      .s_rcqe_index       (cqe_ring_index),
      .s_rcqe_status      (cqe_status),
      .m_cq_event_valid   (cq_event_valid),
      .m_cq_event_ready   (cq_event_ready),
      .m_cq_event_cq      (cq_event_cq),
      .m_cq_event_cause   (cq_event_cause),
      .s_event_irq_valid  (event_irq_valid),
      .s_event_irq_ready  (event_irq_ready),
      .s_event_irq_vector (event_irq_vector),
      .stat_cq_overflow   (cq_overflow),
      .stat_doorbell_error(cq_db_ignored),
      .stat_msix_error    (msix_error_unused),
      .m_cqe_aw_valid     (cqe_aw_valid),
      .m_cqe_aw_ready     (cqe_aw_ready),
      .m_cqe_aw_addr      (cqe_aw_addr),
      .m_cqe_aw_len       (cqe_aw_len),
      .m_cqe_w_valid      (cqe_w_valid),
      .m_cqe_w_ready      (cqe_w_ready),
      .m_cqe_w_data       (cqe_w_data),
      .m_cqe_w_strb       (cqe_w_strb),
      .m_cqe_w_last       (cqe_w_last),
      .s_cqe_b_valid      (cqe_b_valid),
      .s_cqe_b_ready      (cqe_b_ready),
      .s_cqe_b_error      (cqe_b_error),
      .m_msix_aw_valid    (msix_aw_valid),
      .m_msix_aw_ready    (msix_aw_ready),
      .m_msix_aw_addr     (msix_aw_addr),
      .m_msix_aw_len      (msix_aw_len),
      .m_msix_w_valid     (msix_w_valid),
      .m_msix_w_ready     (msix_w_ready),
      .m_msix_w_data      (msix_w_data),
      .m_msix_w_strb      (msix_w_strb),
      .m_msix_w_last      (msix_w_last),
      .s_msix_b_valid     (msix_b_valid),
      .s_msix_b_ready     (msix_b_ready),
      .s_msix_b_error     (msix_b_error)
  );

  // ACK ENGINE
  vtr_ack_engine #(
      .CONN_COUNT(CONN_COUNT),
      .TICK_W    (TICK_W)
  ) u_ack_engine (
      .clk                       (clk),
      .rst                       (rst),
      .init_done                 (ctx_init_done),
      .cfg_ack_coalesce          (cfg_ack_coalesce),
      .cfg_rnr_delay             (cfg_rnr_delay),
      .tick_now                  (tick_now),
      .s_cmd_valid               (ack_cmd_valid),
      .s_cmd_ready               (ack_cmd_ready),
      .s_cmd_conn                (ack_cmd_index[CONN_W-1:0]),
      .m_cmd_done                (ack_cmd_done),
      .pend_free                 (pend_free),
      .pend_reserve              (pend_reserve),
      .s_placed_valid            (placed_valid),
      .s_placed_ready            (placed_ready),
      .s_placed_conn             (placed_conn),
      .s_placed_gen              (placed_gen),
      .s_placed_psn              (placed_psn),
      .s_placed_opcode           (placed_opcode),
      .s_placed_flags            (placed_flags),
      .s_placed_msg_id           (placed_msg_id),
      .s_placed_msg_len          (placed_msg_len),
      .s_placed_ecn_ce           (placed_ecn_ce),
      .s_placed_rslot            (placed_rslot),
      .s_placed_snapshot_psn     (placed_snapshot_psn),
      .s_placed_snapshot_map     (placed_snapshot_map),
      .s_placed_gap_changed      (placed_gap_changed),
      .s_placed_write_error      (placed_write_error),
      .s_dup_valid               (dup_ack_valid),
      .s_dup_ready               (dup_ack_ready),
      .s_dup_conn                (dup_ack_conn),
      .s_dup_gen                 (dup_ack_gen),
      .m_rctx_req_valid          (ctx_req_valid[CLIENT_ACK_RESP]),
      .m_rctx_req_ready          (ctx_req_ready[CLIENT_ACK_RESP]),
      .m_rctx_req_op             (ctx_req_op[CLIENT_ACK_RESP*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_rctx_req_rec            (ctx_req_rec[CLIENT_ACK_RESP*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_rctx_req_conn           (ctx_req_conn[CLIENT_ACK_RESP*CONN_W+:CONN_W]),
      .m_rctx_req_gen            (ctx_req_gen[CLIENT_ACK_RESP*`VTR_GEN_W+:`VTR_GEN_W]),
      .m_rctx_req_data           (ctx_req_data[CLIENT_ACK_RESP*`VTR_CFG_W+:`VTR_CFG_W]),
      .m_rctx_write_valid        (ctx_write_valid[CLIENT_ACK_RESP]),
      .m_rctx_write_ready        (ctx_write_ready[CLIENT_ACK_RESP]),
      .m_rctx_write_op           (ctx_write_op[CLIENT_ACK_RESP*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_rctx_write_rec          (ctx_write_rec[CLIENT_ACK_RESP*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_rctx_write_conn         (ctx_write_conn[CLIENT_ACK_RESP*CONN_W+:CONN_W]),
      .m_rctx_write_data         (ctx_write_data[CLIENT_ACK_RESP*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_rctx_rsp_valid          (ctx_rsp_valid[CLIENT_ACK_RESP]),
      .s_rctx_rsp_ready          (ctx_rsp_ready[CLIENT_ACK_RESP]),
      .s_rctx_rsp_data           (ctx_rsp_data[CLIENT_ACK_RESP*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_rctx_rsp_mismatch       (ctx_rsp_mismatch[CLIENT_ACK_RESP]),
      .m_rdesc_consume_valid     (rdesc_consume_valid),
      .m_rdesc_consume_ready     (rdesc_consume_ready),
      .m_rdesc_consume_conn      (rdesc_consume_conn),
      .m_rdesc_consume_gen       (rdesc_consume_gen),
      .m_rdesc_consume_seq       (rdesc_consume_seq),
      .m_rdesc_consume_byte_count(rdesc_consume_byte_count),
      .m_rwork_activate_valid    (rwork_activate_valid),
      .m_rwork_activate_ready    (rwork_activate_ready),
      .m_rwork_activate_conn     (rwork_activate_conn),
      .m_rwork_activate_gen      (rwork_activate_gen),
      .m_rwork_activate_rslot    (rwork_activate_rslot),
      .m_rfault_valid            (ack_rfault_valid),
      .m_rfault_ready            (ack_rfault_ready),
      .m_rfault_conn             (rx_fault_conn),
      .m_rfault_gen              (rx_fault_gen),
      .m_rfault_status           (rx_fault_status),
      .s_ack_in_valid            (ack_in_valid),
      .s_ack_in_ready            (ack_in_ready),
      .s_ack_in_conn             (ack_in_conn_index[CONN_W-1:0]),
      .s_ack_in_gen              (ack_in_gen),
      .s_ack_in_psn              (ack_in_psn),
      .s_ack_in_syndrome         (ack_in_syndrome),
      .s_ack_in_flags            (ack_in_flags),
      .s_ack_in_nak_psn          (ack_in_nak_psn),
      .s_ack_in_sack_base        (ack_in_sack_base),
      .s_ack_in_sack_map         (ack_in_sack_map),
      .s_expiry_valid            (expiry_valid),
      .s_expiry_ready            (expiry_ready),
      .s_expiry_conn             (expiry_conn),
      .s_expiry_retry_exceeded   (expiry_retry_exceeded),
      .s_expiry_probe            (expiry_probe),
      .m_qctx_req_valid          (ctx_req_valid[CLIENT_ACK_REQ]),
      .m_qctx_req_ready          (ctx_req_ready[CLIENT_ACK_REQ]),
      .m_qctx_req_op             (ctx_req_op[CLIENT_ACK_REQ*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_qctx_req_rec            (ctx_req_rec[CLIENT_ACK_REQ*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_qctx_req_conn           (ctx_req_conn[CLIENT_ACK_REQ*CONN_W+:CONN_W]),
      .m_qctx_req_gen            (ctx_req_gen[CLIENT_ACK_REQ*`VTR_GEN_W+:`VTR_GEN_W]),
      .m_qctx_req_data           (ctx_req_data[CLIENT_ACK_REQ*`VTR_CFG_W+:`VTR_CFG_W]),
      .m_qctx_write_valid        (ctx_write_valid[CLIENT_ACK_REQ]),
      .m_qctx_write_ready        (ctx_write_ready[CLIENT_ACK_REQ]),
      .m_qctx_write_op           (ctx_write_op[CLIENT_ACK_REQ*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_qctx_write_rec          (ctx_write_rec[CLIENT_ACK_REQ*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_qctx_write_conn         (ctx_write_conn[CLIENT_ACK_REQ*CONN_W+:CONN_W]),
      .m_qctx_write_data         (ctx_write_data[CLIENT_ACK_REQ*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_qctx_rsp_valid          (ctx_rsp_valid[CLIENT_ACK_REQ]),
      .s_qctx_rsp_ready          (ctx_rsp_ready[CLIENT_ACK_REQ]),
      .s_qctx_rsp_data           (ctx_rsp_data[CLIENT_ACK_REQ*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_qctx_rsp_mismatch       (ctx_rsp_mismatch[CLIENT_ACK_REQ]),
      .m_wake_valid              (wake_valid[1]),
      .m_wake_ready              (wake_ready[1]),
      .m_wake_conn               (wake_conn[CONN_W+:CONN_W]),
      .m_wake_cause              (wake_cause[`VTR_WAKE_W+:`VTR_WAKE_W]),
      .m_ecn_valid               (ecn_valid),
      .m_ecn_ready               (ecn_ready),
      .m_ecn_conn                (ecn_conn),
      .m_ecn_gen                 (ecn_gen),
      .builder_arm               (tx_arm_take),
      .builder_arm_conn          (tx_arm_conn),
      .m_arm_valid               (ack_arm_valid),
      .m_arm_ready               (ack_arm_ready),
      .m_arm_conn                (ack_arm_conn),
      .m_arm_cancel              (ack_arm_cancel),
      .m_arm_reset_backoff       (ack_arm_reset_backoff),
      .m_sdesc_retire_valid      (sdesc_retire_valid),
      .m_sdesc_retire_ready      (sdesc_retire_ready),
      .m_sdesc_retire_conn       (sdesc_retire_conn),
      .m_sdesc_retire_gen        (sdesc_retire_gen),
      .m_sdesc_retire_seq        (sdesc_retire_seq),
      .m_sdesc_retire_count      (sdesc_retire_count),
      .m_sdesc_retire_reads      (sdesc_retire_reads),
      .m_fault_valid             (ack_fault_valid),
      .m_fault_ready             (ack_fault_ready),
      .m_fault_conn              (ack_fault_conn),
      .m_fault_gen               (ack_fault_gen),
      .m_fault_seq               (ack_fault_seq),
      .m_fault_status            (ack_fault_status),
      .m_error_valid             (ack_error_valid),
      .m_error_ready             (ack_error_ready),
      .m_error_conn              (ack_error_conn),
      .m_error_gen               (ack_error_gen),
      .m_error_status            (ack_error_status),
      .m_rsack_valid             (),
      .m_rsack_ready             (1'b1),
      .m_rsack_conn              (),
      .m_rsack_gen               (),
      .m_rsack_seq               (),
      .m_rsack_map               (),
      .stat_nak_rnr              (),
      .stat_nak_access           (),
      .stat_nak_invalid          (),
      .stat_ecn_echo             (),
      .stat_timeout              (),
      .stat_retry_exceeded       (),
      .stat_holes_marked         (),
      .s_nak_valid               (nak_valid),
      .s_nak_ready               (nak_ready),
      .s_nak_conn                (nak_conn),
      .s_nak_gen                 (nak_gen),
      .s_nak_psn                 (nak_psn),
      .s_nak_syndrome            (nak_syndrome),
      .m_ackreq_valid            (ackreq_valid),
      .m_ackreq_ready            (ackreq_ready),
      .m_ackreq_conn             (ackreq_conn),
      .m_ackreq_gen              (ackreq_gen),
      .m_ackreq_syndrome         (ackreq_syndrome),
      .m_ackreq_nak_psn          (ackreq_nak_psn),
      .nak_merged                (nak_merged_unused)
  );

  // TIMERS
  // The builder arms without cancel or backoff reset. The ACK engine sees
  // each of its arms, to drop a cancel of its own that the arm overtook.
  assign tx_arm_take = tx_arm_valid && tx_arm_ready;

  vtr_stream_merge #(
      .N    (2),
      .WIDTH(ARM_W)
  ) u_arm_merge (
      .clk    (clk),
      .rst    (rst),
      .s_valid({ack_arm_valid, tx_arm_valid}),
      .s_ready({ack_arm_ready, tx_arm_ready}),
      .s_data ({ack_arm_conn, ack_arm_cancel, ack_arm_reset_backoff, tx_arm_conn, 2'b00}),
      .m_valid(arm_valid),
      .m_ready(arm_ready),
      .m_data (arm_data)
  );

  vtr_rto_timer #(
      .CONN_COUNT(CONN_COUNT)
  ) u_rto_timer (
      .clk                    (clk),
      .rst                    (rst),
      .s_arm_valid            (arm_valid),
      .s_arm_ready            (arm_ready),
      .s_arm_conn             (arm_data[ARM_W-1:2]),
      .s_arm_cancel           (arm_data[1]),
      .s_arm_reset_backoff    (arm_data[0]),
      .s_setup_valid          (timer_setup_valid),
      .s_setup_ready          (timer_setup_ready),
      .s_setup_conn           (timer_setup_conn),
      .s_setup_destroy        (timer_setup_destroy),
      .s_setup_modify         (timer_setup_modify),
      .s_setup_rto            (timer_setup_rto),
      .s_query_valid          (timer_query_valid),
      .s_query_ready          (timer_query_ready),
      .s_query_conn           (timer_query_conn),
      .m_query_valid          (timer_answer_valid),
      .m_query_rto            (timer_answer_rto),
      .retry_limit            (cfg_retry_limit),
      .m_expiry_valid         (expiry_valid),
      .m_expiry_ready         (expiry_ready),
      .m_expiry_conn          (expiry_conn),
      .m_expiry_count         (expiry_count_unused),
      .m_expiry_retry_exceeded(expiry_retry_exceeded),
      .m_expiry_deadline      (expiry_deadline_unused),
      .m_expiry_probe         (expiry_probe),
      .init_done              (timer_init_done),
      .tick_now               (tick_now),
      .fire_valid             (fire_valid_unused),
      .fire_tick              (fire_tick_unused)
  );

  // CONGESTION CONTROL
  vtr_cc #(
      .CONN_COUNT(CONN_COUNT)
  ) u_cc (
      .clk                  (clk),
      .rst                  (rst),
      .s_rate_valid         (cc_rate_valid),
      .s_rate_ready         (cc_rate_ready),
      .s_rate_conn          (cc_rate_conn),
      .s_rate_peak          (cc_rate_peak),
      .s_rate_gen           (cc_rate_gen),
      .s_ecn_valid          (ecn_valid),
      .s_ecn_ready          (ecn_ready),
      .s_ecn_conn           (ecn_conn),
      .s_ecn_gen            (ecn_gen),
      .cfg_decrease_factor  (cfg_cc_decrease),
      .cfg_decrease_interval(cfg_cc_interval),
      .cfg_increase_step    (cfg_cc_increase),
      .cfg_increase_period  (cfg_cc_sweep),
      .m_cap_valid          (cap_valid),
      .m_cap_ready          (cap_ready),
      .m_cap_conn           (cap_conn),
      .m_cap_rate           (cap_rate),
      .init_done            (cc_init_done),
      .stat_decrease        (cc_decrease_stat)
  );

  // PACER
  vtr_pacer #(
      .CONN_COUNT(CONN_COUNT),
      .WAKE_PORTS(WAKE_PORTS)
  ) u_pacer (
      .clk            (clk),
      .rst            (rst),
      .init_done      (pacer_init_done),
      .time_now       (pacer_time_now),
      .cfg_enable     (cfg_enable),
      .s_rate_valid   (pacer_rate_valid),
      .s_rate_ready   (pacer_rate_ready),
      .s_rate_conn    (pacer_rate_conn),
      .s_rate_peak    (pacer_rate_peak),
      .s_rate_average (pacer_rate_average),
      .s_rate_burst   (pacer_rate_burst),
      .s_clear_valid  (pacer_clear_valid),
      .s_clear_ready  (pacer_clear_ready),
      .s_clear_conn   (pacer_clear_conn),
      .s_cap_valid    (cap_valid),
      .s_cap_ready    (cap_ready),
      .s_cap_conn     (cap_conn),
      .s_cap_rate     (cap_rate),
      .s_wake_valid   (wake_valid),
      .s_wake_ready   (wake_ready),
      .s_wake_conn    (wake_conn),
      .s_wake_cause   (wake_cause),
      .s_report_valid (report_valid),
      .s_report_ready (report_ready),
      .s_report_conn  (report_conn),
      .s_report_bytes (report_bytes),
      .s_report_more  (report_more),
      .m_release_valid(release_valid),
      .m_release_ready(release_ready),
      .m_release_conn (release_conn),
      .stat_valid     (release_stat_valid),
      .stat_conn      (release_stat_conn_unused),
      .stat_ideal     (release_stat_ideal),
      .stat_late      (release_stat_late)
  );

  // PACKET BUILDER
  vtr_tx_builder #(
      .CONN_COUNT(CONN_COUNT)
  ) u_tx_builder (
      .clk                  (clk),
      .rst                  (rst),
      .init_done            (tx_init_done),
      .cfg_local_mac        (cfg_local_mac),
      .cfg_local_ip4        (cfg_local_ip4),
      .cfg_local_ip6        (cfg_local_ip6),
      .cfg_udp_port         (cfg_udp_port),
      .s_release_valid      (release_valid),
      .s_release_ready      (release_ready),
      .s_release_conn       (release_conn),
      .s_ideal_valid        (release_stat_valid),
      .s_ideal_cycle        (release_stat_ideal),
      .s_ideal_late         (release_stat_late),
      .time_now             (pacer_time_now),
      .m_report_valid       (report_valid),
      .m_report_ready       (report_ready),
      .m_report_conn        (report_conn),
      .m_report_bytes       (report_bytes),
      .m_report_more        (report_more),
      .m_report_late        (report_late),
      .m_ctx_req_valid      (ctx_req_valid[CLIENT_TX_DATA]),
      .m_ctx_req_ready      (ctx_req_ready[CLIENT_TX_DATA]),
      .m_ctx_req_op         (ctx_req_op[CLIENT_TX_DATA*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_ctx_req_rec        (ctx_req_rec[CLIENT_TX_DATA*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_ctx_req_conn       (ctx_req_conn[CLIENT_TX_DATA*CONN_W+:CONN_W]),
      .m_ctx_req_gen        (ctx_req_gen[CLIENT_TX_DATA*`VTR_GEN_W+:`VTR_GEN_W]),
      .m_ctx_req_data       (ctx_req_data[CLIENT_TX_DATA*`VTR_CFG_W+:`VTR_CFG_W]),
      .m_ctx_write_valid    (ctx_write_valid[CLIENT_TX_DATA]),
      .m_ctx_write_ready    (ctx_write_ready[CLIENT_TX_DATA]),
      .m_ctx_write_op       (ctx_write_op[CLIENT_TX_DATA*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_ctx_write_rec      (ctx_write_rec[CLIENT_TX_DATA*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_ctx_write_conn     (ctx_write_conn[CLIENT_TX_DATA*CONN_W+:CONN_W]),
      .m_ctx_write_data     (ctx_write_data[CLIENT_TX_DATA*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_ctx_rsp_valid      (ctx_rsp_valid[CLIENT_TX_DATA]),
      .s_ctx_rsp_ready      (ctx_rsp_ready[CLIENT_TX_DATA]),
      .s_ctx_rsp_data       (ctx_rsp_data[CLIENT_TX_DATA*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_ctx_rsp_mismatch   (ctx_rsp_mismatch[CLIENT_TX_DATA]),
      .m_actx_req_valid     (ctx_req_valid[CLIENT_TX_ACK]),
      .m_actx_req_ready     (ctx_req_ready[CLIENT_TX_ACK]),
      .m_actx_req_op        (ctx_req_op[CLIENT_TX_ACK*`VTR_CTX_OP_W+:`VTR_CTX_OP_W]),
      .m_actx_req_rec       (ctx_req_rec[CLIENT_TX_ACK*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_actx_req_conn      (ctx_req_conn[CLIENT_TX_ACK*CONN_W+:CONN_W]),
      .m_actx_req_gen       (ctx_req_gen[CLIENT_TX_ACK*`VTR_GEN_W+:`VTR_GEN_W]),
      .m_actx_req_data      (ctx_req_data[CLIENT_TX_ACK*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_actx_rsp_valid     (ctx_rsp_valid[CLIENT_TX_ACK]),
      .s_actx_rsp_ready     (ctx_rsp_ready[CLIENT_TX_ACK]),
      .s_actx_rsp_data      (ctx_rsp_data[CLIENT_TX_ACK*`VTR_CFG_W+:`VTR_CFG_W]),
      .s_actx_rsp_mismatch  (ctx_rsp_mismatch[CLIENT_TX_ACK]),
      .m_sctx_req_valid     (ctx_req_valid[CLIENT_TX_SNAP]),
      .m_sctx_req_ready     (ctx_req_ready[CLIENT_TX_SNAP]),
      .m_sctx_req_rec       (ctx_req_rec[CLIENT_TX_SNAP*`VTR_CTX_REC_W+:`VTR_CTX_REC_W]),
      .m_sctx_req_conn      (ctx_req_conn[CLIENT_TX_SNAP*CONN_W+:CONN_W]),
      .s_sctx_rsp_valid     (ctx_rsp_valid[CLIENT_TX_SNAP]),
      .s_sctx_rsp_ready     (ctx_rsp_ready[CLIENT_TX_SNAP]),
      .s_sctx_rsp_data      (ctx_rsp_data[CLIENT_TX_SNAP*`VTR_CFG_W+:`VTR_CFG_W]),
      .m_sdesc_valid        (sdesc_valid),
      .m_sdesc_ready        (sdesc_ready),
      .m_sdesc_conn         (sdesc_conn),
      .m_sdesc_gen          (sdesc_gen),
      .m_sdesc_seq          (sdesc_seq),
      .m_sdesc_take         (sdesc_take),
      .m_sdesc_first_psn    (sdesc_first_psn),
      .m_sdesc_send_seq     (sdesc_send_seq),
      .m_sdesc_read_seq     (sdesc_read_seq),
      .s_sdesc_valid        (sdesc_rsp_valid),
      .s_sdesc_ready        (sdesc_rsp_ready),
      .s_sdesc_hit          (sdesc_rsp_hit),
      .s_sdesc_read_response(sdesc_rsp_read_response),
      .s_sdesc_opcode       (sdesc_rsp_opcode),
      .s_sdesc_length       (sdesc_rsp_length),
      .s_sdesc_laddr        (sdesc_rsp_laddr),
      .s_sdesc_lkey         (sdesc_rsp_lkey),
      .s_sdesc_raddr        (sdesc_rsp_raddr),
      .s_sdesc_rkey         (sdesc_rsp_rkey),
      .s_sdesc_msg_id       (sdesc_rsp_msg_id),
      .s_sdesc_first_psn    (sdesc_rsp_first_psn),
      .m_txck_valid         (txck_valid),
      .m_txck_ready         (txck_ready),
      .m_txck_conn          (txck_conn),
      .m_txck_gen           (txck_gen),
      .m_txck_key           (txck_key),
      .m_txck_vaddr         (txck_vaddr),
      .m_txck_len           (txck_len),
      .m_txck_remote        (txck_remote),
      .s_txck_valid         (txck_rsp_valid),
      .s_txck_ready         (txck_rsp_ready),
      .s_txck_ok            (txck_rsp_ok),
      .s_txck_error         (txck_rsp_error),
      .s_txck_paddr         (txck_rsp_paddr),
      .s_txck_paddr_next    (txck_rsp_paddr_next),
      .s_txck_page          (txck_rsp_page),
      .m_pay_ar_valid       (pay_ar_valid),
      .m_pay_ar_ready       (pay_ar_ready),
      .m_pay_ar_addr        (pay_ar_addr),
      .m_pay_ar_bytes       (pay_ar_bytes),
      .m_pay_ar_cookie      (pay_ar_cookie),
      .s_pay_r_valid        (pay_r_valid),
      .s_pay_r_ready        (pay_r_ready),
      .s_pay_r_cookie       (pay_r_cookie),
      .s_pay_r_data         (pay_r_data),
      .s_pay_r_last         (pay_r_last),
      .s_pay_r_error        (pay_r_error),
      .m_arm_valid          (tx_arm_valid),
      .m_arm_ready          (tx_arm_ready),
      .m_arm_conn           (tx_arm_conn),
      .m_fault_valid        (tx_fault_valid),
      .m_fault_ready        (tx_fault_ready),
      .m_fault_conn         (tx_fault_conn),
      .m_fault_gen          (tx_fault_gen),
      .m_fault_seq          (tx_fault_seq),
      .m_fault_status       (tx_fault_status),
      .s_stop_valid         (ack_stop_valid),
      .s_stop_ready         (ack_stop_ready),
      .s_stop_conn          (ack_fault_conn),
      .s_stop_gen           (ack_fault_gen),
      .s_rxstop_valid       (rx_stop_valid),
      .s_rxstop_ready       (rx_stop_ready),
      .s_rxstop_conn        (rx_fault_conn),
      .s_rxstop_gen         (rx_fault_gen),
      .state_stop           (csr_state_stop),
      .state_stop_conn      (ctx_req_conn[CLIENT_CSR*CONN_W+:CONN_W]),
      .state_stop_gen       (ctx_req_gen[CLIENT_CSR*`VTR_GEN_W+:`VTR_GEN_W]),
      .s_ackreq_valid       (ackreq_valid),
      .s_ackreq_ready       (ackreq_ready),
      .s_ackreq_conn        (ackreq_conn),
      .s_ackreq_gen         (ackreq_gen),
      .s_ackreq_syndrome    (ackreq_syndrome),
      .s_ackreq_nak_psn     (ackreq_nak_psn),
      .m_axis_tx_tvalid     (m_axis_tx_tvalid),
      .m_axis_tx_tready     (m_axis_tx_tready),
      .m_axis_tx_tdata      (m_axis_tx_tdata),
      .m_axis_tx_tkeep      (m_axis_tx_tkeep),
      .m_axis_tx_tlast      (m_axis_tx_tlast),
      .stat_port_valid      (tx_stat_port_valid),
      .stat_port_late       (tx_stat_port_late),
      .stat_retransmit      (tx_stat_retransmit),
      .stat_ack             (tx_stat_ack)
  );

endmodule
