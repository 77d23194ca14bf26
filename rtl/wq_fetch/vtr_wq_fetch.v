// Work-queue fetch: host rings, descriptor store, responder read work and receive cache.
`include "vtr_defs.vh"

module vtr_wq_fetch #(
    parameter CONN_COUNT   = `VTR_CONN_MAX,
    parameter SEND_SLOTS   = `VTR_SEND_DESC_COUNT,  // power of two
    parameter READ_SLOTS   = `VTR_READ_WORK_COUNT,  // power of two, at most 1,024
    parameter MAP_SETS     = 512,
    parameter MAP_WAYS     = 8,
    parameter RECV_SETS    = 256,
    parameter RECV_WAYS    = 4,
    parameter COOKIES      = 8,                     // send reads, 2 to 16
    parameter RECV_COOKIES = 16,                    // receive reads, 4 to 64
    parameter CONN_W       = $clog2(CONN_COUNT)     // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    input wire [6:0] cfg_send_credit,
    input wire [`VTR_CREDIT_W-1:0] cfg_recv_credit,

    // Commands
    input  wire                  s_cmd_valid,
    output wire                  s_cmd_ready,
    input  wire [           1:0] s_cmd_op,
    input  wire [    CONN_W-1:0] s_cmd_conn,
    input  wire [`VTR_GEN_W-1:0] s_cmd_gen,
    input  wire [          63:0] s_cmd_sq_base,
    input  wire [           3:0] s_cmd_sq_log,
    input  wire [          63:0] s_cmd_rq_base,
    input  wire [           3:0] s_cmd_rq_log,
    input  wire [ `VTR_CQ_W-1:0] s_cmd_send_cq,
    input  wire [ `VTR_CQ_W-1:0] s_cmd_recv_cq,
    output reg                   m_cmd_done_valid,
    output reg  [           1:0] m_cmd_done_status,

    // Doorbells
    input  wire              s_db_valid,
    output wire              s_db_ready,
    input  wire              s_db_recv,
    input  wire [CONN_W-1:0] s_db_conn,
    input  wire [      15:0] s_db_index,
    output reg               db_ignored,

    // Descriptor reads
    output wire         m_desc_ar_valid,
    input  wire         m_desc_ar_ready,
    output wire [ 63:0] m_desc_ar_addr,
    output wire [  8:0] m_desc_ar_bytes,
    output wire [  7:0] m_desc_ar_cookie,
    input  wire         s_desc_r_valid,
    output wire         s_desc_r_ready,
    input  wire [  7:0] s_desc_r_cookie,
    input  wire [511:0] s_desc_r_data,
    input  wire         s_desc_r_last,
    input  wire         s_desc_r_error,

    // Wake-ups to the pacer
    output wire                   m_wake_valid,
    input  wire                   m_wake_ready,
    output wire [     CONN_W-1:0] m_wake_conn,
    output wire [`VTR_WAKE_W-1:0] m_wake_cause,

    // Packet builder lookup
    input  wire                      s_sdesc_valid,
    output wire                      s_sdesc_ready,
    input  wire [        CONN_W-1:0] s_sdesc_conn,
    input  wire [    `VTR_GEN_W-1:0] s_sdesc_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_seq,
    input  wire                      s_sdesc_take,
    input  wire [    `VTR_PSN_W-1:0] s_sdesc_first_psn,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_send_seq,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_read_seq,
    output wire                      m_sdesc_valid,
    input  wire                      m_sdesc_ready,
    output wire                      m_sdesc_hit,
    output wire                      m_sdesc_read_response,
    output wire [               7:0] m_sdesc_opcode,
    output wire [    `VTR_LEN_W-1:0] m_sdesc_length,
    output wire [   `VTR_ADDR_W-1:0] m_sdesc_laddr,
    output wire [    `VTR_KEY_W-1:0] m_sdesc_lkey,
    output wire [   `VTR_ADDR_W-1:0] m_sdesc_raddr,
    output wire [    `VTR_KEY_W-1:0] m_sdesc_rkey,
    output wire [`VTR_MSG_SEQ_W-1:0] m_sdesc_msg_id,
    output wire [    `VTR_PSN_W-1:0] m_sdesc_first_psn,

    // Admission: receive descriptor lookup
    input  wire                      s_rdesc_valid,
    output wire                      s_rdesc_ready,
    input  wire [        CONN_W-1:0] s_rdesc_conn,
    input  wire [    `VTR_GEN_W-1:0] s_rdesc_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_rdesc_seq,
    output wire                      m_rdesc_valid,
    input  wire                      m_rdesc_ready,
    output wire                      m_rdesc_hit,
    output wire [   `VTR_ADDR_W-1:0] m_rdesc_addr,
    output wire [    `VTR_KEY_W-1:0] m_rdesc_key,
    output wire [    `VTR_LEN_W-1:0] m_rdesc_length,

    // Admission: responder slot
    input  wire                     s_rslot_valid,
    output wire                     s_rslot_ready,
    input  wire [       CONN_W-1:0] s_rslot_conn,
    input  wire [   `VTR_GEN_W-1:0] s_rslot_gen,
    input  wire                     s_rslot_expected,
    input  wire [   `VTR_PSN_W-1:0] s_rslot_psn,
    input  wire [`VTR_MSG_ID_W-1:0] s_rslot_msg_id,
    input  wire [   `VTR_KEY_W-1:0] s_rslot_key,
    input  wire [  `VTR_ADDR_W-1:0] s_rslot_vaddr,
    input  wire [   `VTR_LEN_W-1:0] s_rslot_len,
    input  wire [   `VTR_KEY_W-1:0] s_rslot_sink_key,
    input  wire [  `VTR_ADDR_W-1:0] s_rslot_sink_vaddr,
    output wire                     m_rslot_valid,
    input  wire                     m_rslot_ready,
    output wire                     m_rslot_granted,
    output wire [              9:0] m_rslot_slot,

    // ACK engine
    input  wire                      s_rdesc_consume_valid,
    output wire                      s_rdesc_consume_ready,
    input  wire [        CONN_W-1:0] s_rdesc_consume_conn,
    input  wire [    `VTR_GEN_W-1:0] s_rdesc_consume_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_rdesc_consume_seq,
    input  wire [    `VTR_LEN_W-1:0] s_rdesc_consume_byte_count,
    input  wire                      s_rwork_activate_valid,
    output wire                      s_rwork_activate_ready,
    input  wire [        CONN_W-1:0] s_rwork_activate_conn,
    input  wire [    `VTR_GEN_W-1:0] s_rwork_activate_gen,
    input  wire [               9:0] s_rwork_activate_rslot,
    input  wire                      s_sdesc_retire_valid,
    output wire                      s_sdesc_retire_ready,
    input  wire [        CONN_W-1:0] s_sdesc_retire_conn,
    input  wire [    `VTR_GEN_W-1:0] s_sdesc_retire_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_retire_seq,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_retire_count,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_sdesc_retire_reads,

    // Faults
    input  wire                      s_tx_fault_valid,
    output wire                      s_tx_fault_ready,
    input  wire [        CONN_W-1:0] s_tx_fault_conn,
    input  wire [    `VTR_GEN_W-1:0] s_tx_fault_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_tx_fault_seq,
    input  wire [     `VTR_ST_W-1:0] s_tx_fault_status,
    input  wire                      s_ack_fault_valid,
    output wire                      s_ack_fault_ready,
    input  wire [        CONN_W-1:0] s_ack_fault_conn,
    input  wire [    `VTR_GEN_W-1:0] s_ack_fault_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_ack_fault_seq,
    input  wire [     `VTR_ST_W-1:0] s_ack_fault_status,
    input  wire                      s_rx_fault_valid,
    output wire                      s_rx_fault_ready,
    input  wire [        CONN_W-1:0] s_rx_fault_conn,
    input  wire [    `VTR_GEN_W-1:0] s_rx_fault_gen,
    input  wire [     `VTR_ST_W-1:0] s_rx_fault_status,

    // Completions
    output wire                      m_cqe_valid,
    input  wire                      m_cqe_ready,
    output wire [        CONN_W-1:0] m_cqe_conn,
    output wire [    `VTR_GEN_W-1:0] m_cqe_gen,
    output wire [     `VTR_CQ_W-1:0] m_cqe_cq,
    output wire                      m_cqe_recv,
    output wire [               7:0] m_cqe_opcode,
    output wire [     `VTR_ST_W-1:0] m_cqe_status,
    output wire [              63:0] m_cqe_wr_id,
    output wire [    `VTR_LEN_W-1:0] m_cqe_byte_count,
    output wire [`VTR_MSG_SEQ_W-1:0] m_cqe_ring_index,

    // Connections moved to error here
    output wire                  m_error_valid,
    input  wire                  m_error_ready,
    output wire [    CONN_W-1:0] m_error_conn,
    output wire [`VTR_GEN_W-1:0] m_error_gen,
    output wire [ `VTR_ST_W-1:0] m_error_status,

    // Done-index query
    input  wire                      s_query_valid,
    output wire                      s_query_ready,
    input  wire [        CONN_W-1:0] s_query_conn,
    output wire                      m_query_valid,
    input  wire                      m_query_ready,
    output wire [`VTR_MSG_SEQ_W-1:0] m_query_sq_done,
    output wire [`VTR_MSG_SEQ_W-1:0] m_query_rq_done
);

  // ==========================================================================
  // CONSTANTS
  // ==========================================================================

  localparam SEQ_W = `VTR_MSG_SEQ_W;
  localparam SEND_W = $clog2(SEND_SLOTS);
  localparam READ_W = $clog2(READ_SLOTS);
  localparam PTR_W = $clog2(SEND_SLOTS + READ_SLOTS);
  localparam COOKIE_W = $clog2(COOKIES);
  localparam MAP_SET_W = $clog2(MAP_SETS);
  localparam SWEEP_TABLES = (MAP_SETS > RECV_SETS) ? MAP_SETS : RECV_SETS;
  localparam SWEEP_COUNT = (CONN_COUNT > SWEEP_TABLES) ? CONN_COUNT : SWEEP_TABLES;
  localparam SWEEP_W = $clog2(SWEEP_COUNT + 1);

  localparam KIND_MSG = 2'd0;
  localparam MAP_FIND = 2'd0;
  localparam MAP_REMOVE = 2'd2;
  localparam MAP_RETIRE = 2'd3;

  localparam CMD_CREATE = 2'd0;
  localparam CMD_DESTROY = 2'd1;
  localparam CMD_ERROR = 2'd2;

  // Engine sources, also the arbiter's request bits
  localparam SRC_RDATA = 0;
  localparam SRC_RETIRE = 1;
  localparam SRC_TAKE_FAULT = 2;
  localparam SRC_TX_FAULT = 3;
  localparam SRC_ACK_FAULT = 4;
  localparam SRC_RX_FAULT = 5;
  localparam SRC_DB = 6;
  localparam SRC_ISSUE = 7;
  localparam SRC_CMD = 8;
  localparam SRC_UNPARK = 9;
  localparam SRC_COUNT = 10;
  localparam SRC_W = 4;

  // Queue state word
  localparam Q_VALID = 0;
  localparam Q_ERROR = 1;
  localparam Q_GEN = 2;
  localparam Q_SQ_LOG = 10;
  localparam Q_RQ_LOG = 14;
  localparam Q_SEND_CQ = 18;
  localparam Q_RECV_CQ = 28;
  localparam Q_SQ_BASE = 38;
  localparam Q_RQ_BASE = 102;
  localparam Q_SQ_PROD = 166;
  localparam Q_SQ_FETCH = 182;
  localparam Q_SQ_DONE = 198;
  localparam Q_RQ_PROD = 214;
  localparam Q_RETIRE = 230;
  localparam Q_SQ_BUSY = 246;
  localparam Q_QUEUED = 247;
  localparam Q_ERR_NAMED = 248;
  localparam Q_ERR_SEQ = 249;
  localparam Q_ERR_STATUS = 265;
  localparam Q_SQ_PARKED = 273;
  localparam Q_PARK_QUEUED = 274;
  localparam Q_ACKED = 275;
  localparam Q_READ_CREDIT = 291;
  localparam Q_SWEPT = 307;
  localparam Q_SQ_FAIL_MASK = 323;
  localparam Q_SQ_FAIL_INDEX = 327;
  localparam Q_SQ_FAIL_HOST = 343;
  localparam QS_W = 344;

  // Completion word of a send slot
  localparam SW_OPCODE = 0;
  localparam SW_FLAGS = 8;
  localparam SW_LENGTH = 16;
  localparam SW_WR_ID = 48;
  localparam SW_RING = 112;
  localparam SEND_WORD_W = 128;

  // Engine states
  localparam S_IDLE = 6'd0;
  localparam S_QRD = 6'd1;
  localparam S_QGET = 6'd2;
  localparam S_QWR = 6'd3;
  localparam S_DB = 6'd4;
  localparam S_IS_COUNT = 6'd5;
  localparam S_IS_ISSUE = 6'd6;
  localparam S_RD_BEAT = 6'd7;
  localparam S_DB_RECV = 6'd9;
  localparam S_RD_FLUSH = 6'd12;
  localparam S_RD_END = 6'd13;
  localparam S_WK_HOLD = 6'd14;
  localparam S_WK_HOLD_WAIT = 6'd15;
  localparam S_CMD_TAKE = 6'd16;
  localparam S_RT_STREAM = 6'd23;
  localparam S_CMD_CLEAR = 6'd26;
  localparam S_FAULT = 6'd29;
  localparam S_CMD = 6'd30;
  localparam S_ERROR = 6'd31;
  localparam S_WK_MSG = 6'd32;
  localparam S_WK_MSG_WAIT = 6'd33;
  localparam S_WK_SQ = 6'd34;
  localparam S_WK_SQ_WAIT = 6'd35;
  localparam S_WK_ACT = 6'd36;
  localparam S_WK_ACT_WAIT = 6'd37;
  localparam S_WK_RQ = 6'd38;
  localparam S_WK_RQ_WAIT = 6'd39;
  localparam S_WK_END = 6'd40;
  localparam S_SD_READ = 6'd41;
  localparam S_SD_GET = 6'd42;
  localparam S_SD_DONE = 6'd43;
  localparam S_RT_LIMIT = 6'd44;
  localparam S_UNPARK = 6'd47;
  localparam S_RT_SWEEP = 6'd48;
  localparam S_RT_SWEEP_WAIT = 6'd49;
  localparam S_RT_SWEEP_FREE = 6'd50;

  integer i;

  // ==========================================================================
  // INITIALIZATION SWEEP
  // ==========================================================================

  // The free lists are filled by their own counters, because a FIFO may
  // hold off its first pushes after reset.
  localparam SEND_FILL_W = $clog2(SEND_SLOTS + 1);

  reg  [    SWEEP_W-1:0] sweep_reg;
  reg                    sweep_done_reg;
  reg  [SEND_FILL_W-1:0] send_fill_reg;
  reg                    init_done_reg;
  wire                   sweeping;
  wire                   send_filling;
  wire                   read_filled;
  wire                   send_fill_take;

  assign sweeping = !sweep_done_reg;
  assign send_filling = (send_fill_reg != SEND_SLOTS[SEND_FILL_W-1:0]);
  assign init_done = init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= {SWEEP_W{1'b0}};
      sweep_done_reg <= 1'b0;
      send_fill_reg  <= {SEND_FILL_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_reg <= sweep_reg + 1'b1;
        if (sweep_reg == SWEEP_COUNT[SWEEP_W-1:0] - 1'b1) begin
          sweep_done_reg <= 1'b1;
        end
      end
      if (send_fill_take) begin
        send_fill_reg <= send_fill_reg + 1'b1;
      end
      init_done_reg <= sweep_done_reg && !send_filling && read_filled;
    end
  end

  // ==========================================================================
  // STORES
  // ==========================================================================

  // Queue state
  reg               qs_en;
  reg               qs_we;
  reg  [CONN_W-1:0] qs_addr;
  reg  [  QS_W-1:0] qs_wdata;
  wire [  QS_W-1:0] qs_rdata;
  wire              query_read;  // the query takes the port, only in a cycle the engine leaves
  wire [CONN_W-1:0] query_conn;

  vtr_ram_1p #(
      .DEPTH(CONN_COUNT),
      .WIDTH(QS_W)
  ) u_queue_state (
      .clk  (clk),
      .en   (sweeping || qs_en || query_read),
      .we   (sweeping || qs_we),
      .addr (sweeping ? sweep_reg[CONN_W-1:0] : (qs_en ? qs_addr : query_conn)),
      .wdata(sweeping ? {QS_W{1'b0}} : qs_wdata),
      .rdata(qs_rdata)
  );

  // Send store
  reg                    send_en;
  reg                    send_we;
  reg  [     SEND_W-1:0] send_addr;
  reg  [SEND_WORD_W-1:0] send_wdata;
  wire [SEND_WORD_W-1:0] send_rdata;

  vtr_ram_1p #(
      .DEPTH(SEND_SLOTS),
      .WIDTH(SEND_WORD_W)
  ) u_send_store (
      .clk  (clk),
      .en   (send_en),
      .we   (send_we),
      .addr (send_addr),
      .wdata(send_wdata),
      .rdata(send_rdata)
  );

  // Read store port of the take pipeline
  wire                    read_re;
  wire [      READ_W-1:0] read_raddr;
  wire [`VTR_RWORK_W-1:0] read_rdata;

  // Free lists, filled by the sweep
  reg                     send_free_push;
  reg  [      SEND_W-1:0] send_free_slot;
  reg                     send_free_pop;
  wire                    send_free_valid;
  wire [      SEND_W-1:0] send_free_head;
  wire                    send_free_ready;

  assign send_fill_take = send_filling && send_free_ready;

  vtr_fifo #(
      .WIDTH  (SEND_W),
      .DEPTH  (SEND_SLOTS),
      .STORAGE("RAM")
  ) u_send_free (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (send_filling || send_free_push),
      .s_ready    (send_free_ready),
      .s_data     (send_filling ? send_fill_reg[SEND_W-1:0] : send_free_slot),
      .m_valid    (send_free_valid),
      .m_ready    (send_free_pop),
      .m_data     (send_free_head),
      .count      (),
      .almost_full()
  );

  localparam READ_COUNT_W = $clog2(READ_SLOTS + 1);

  reg                     read_free_push;
  reg  [      READ_W-1:0] read_free_slot;
  wire                    read_free_pop;
  wire                    read_free_valid;
  wire [READ_COUNT_W-1:0] read_free_count;
  wire                    read_free_ready;

  // Connections waiting for a fetch, each at most once
  reg                     fetch_push;
  reg  [      CONN_W-1:0] fetch_push_conn;
  wire                    fetch_pop;
  wire                    fetch_valid;
  wire [      CONN_W-1:0] fetch_conn;
  wire                    fetch_ready;

  vtr_fifo #(
      .WIDTH(CONN_W),
      .DEPTH(CONN_COUNT)
  ) u_fetch_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (fetch_push),
      .s_ready    (fetch_ready),
      .s_data     (fetch_push_conn),
      .m_valid    (fetch_valid),
      .m_ready    (fetch_pop),
      .m_data     (fetch_conn),
      .count      (),
      .almost_full()
  );

  // Message map, shared with the take pipeline
  reg                   map_valid;
  reg  [           1:0] map_code;
  reg  [          15:0] map_key;
  wire                  map_ready;
  wire                  map_done;
  wire                  map_answer;
  wire                  map_port_valid;
  wire                  map_port_ready;
  reg  [           1:0] map_owner_reg;  // the take pipeline sent the operation
  wire                  take_map_valid;
  wire [           1:0] take_map_code;
  wire [    CONN_W-1:0] take_map_conn;
  wire [`VTR_GEN_W-1:0] take_map_gen;
  wire [          15:0] take_map_key;
  wire [     PTR_W-1:0] take_map_ptr;
  wire                  take_map_flag;
  wire                  take_free_valid;
  wire [    READ_W-1:0] take_free_slot;
  wire                  take_report_valid;
  wire                  take_report_ready;
  wire [    CONN_W-1:0] take_report_conn;
  wire [`VTR_GEN_W-1:0] take_report_gen;
  wire                  map_hit;
  wire                  map_full;
  wire [     PTR_W-1:0] map_hit_ptr;
  wire                  map_removed;
  wire                  map_compare_read;  // a retire takes a READ credit
  wire                  map_compare_held;  // a READ is kept for want of credit

  // Receive side
  localparam RECV_WALK = 2'd2;
  localparam RECV_CLEAR = 2'd3;

  reg              recv_valid;
  reg  [      1:0] recv_code;
  reg  [SEQ_W-1:0] recv_seq;
  wire             recv_ready;
  wire             recv_done;
  wire [SEQ_W-1:0] recv_rq_done;

  // Receive ring changes, to the receive fetch
  localparam RING_CREATE = 2'd0;
  localparam RING_PROD = 2'd1;
  localparam RING_ERROR = 2'd2;
  localparam RING_DESTROY = 2'd3;

  reg                   ring_valid;
  reg  [           1:0] ring_code;
  reg  [`VTR_GEN_W-1:0] ring_gen;
  reg  [     SEQ_W-1:0] ring_index;
  wire                  recv_destroy_busy;

  // Descriptor reads of the send ring
  reg                   send_ar_valid;
  wire                  send_ar_ready;
  reg  [          63:0] send_ar_addr;
  reg  [           8:0] send_ar_bytes;
  reg  [           7:0] send_ar_cookie;
  wire                  send_r_ready;

  // Faults, with the host read errors of the receive fetch
  wire                  rx_fault_valid;
  wire                  rx_fault_ready;
  wire [    CONN_W-1:0] rx_fault_conn;
  wire [`VTR_GEN_W-1:0] rx_fault_gen;
  wire [ `VTR_ST_W-1:0] rx_fault_status;
  wire                  rx_fault_fetch;  // a host read error of the receive fetch
  reg                   report_reg;

  // ==========================================================================
  // OUTPUT QUEUES
  // ==========================================================================

  localparam CQE_W = CONN_W + `VTR_GEN_W + `VTR_CQ_W + 1 + 8 + `VTR_ST_W + 64 + 32 + 16;
  localparam CQE_DEPTH = 8;
  localparam CQE_COUNT_W = $clog2(CQE_DEPTH + 1);
  localparam ERROR_W = CONN_W + `VTR_GEN_W + `VTR_ST_W;

  reg                    cqe_push;
  reg  [      CQE_W-1:0] cqe_data;
  wire                   cqe_space;
  wire                   engine_cqe_valid;
  wire                   engine_cqe_ready;
  wire [      CQE_W-1:0] engine_cqe_data;
  wire [CQE_COUNT_W-1:0] cqe_count;
  wire                   wake_push;
  wire [     CONN_W-1:0] wake_conn;
  wire [`VTR_WAKE_W-1:0] wake_cause;
  reg  [     CONN_W-1:0] error_conn;
  reg  [ `VTR_GEN_W-1:0] error_gen;
  wire                   wake_space;
  reg                    error_push;
  reg  [  `VTR_ST_W-1:0] error_status;
  wire                   error_space;
  wire                   engine_error_valid;
  wire                   engine_error_ready;
  wire [    ERROR_W-1:0] engine_error_data;

  vtr_fifo #(
      .WIDTH  (CQE_W),
      .DEPTH  (CQE_DEPTH),
      .STORAGE("FLOP")
  ) u_cqe_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(cqe_push),
      .s_ready(cqe_space),
      .s_data(cqe_data),
      .m_valid(engine_cqe_valid),
      .m_ready(engine_cqe_ready),
      .m_data(engine_cqe_data),
      .count(cqe_count),
      .almost_full()
  );

  // Nothing waits for the pacer, because the pacer can itself be waiting
  // for a lookup or for a report that the builder cannot make. Every
  // wake-up comes from the take pipeline, at most one a cycle.
  vtr_wq_wake #(
      .CONN_COUNT(CONN_COUNT)
  ) u_wake_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(wake_push),
      .s_ready(wake_space),
      .s_conn (wake_conn),
      .s_cause(wake_cause),
      .m_valid(m_wake_valid),
      .m_ready(m_wake_ready),
      .m_conn (m_wake_conn),
      .m_cause(m_wake_cause)
  );

  vtr_fifo #(
      .WIDTH  (ERROR_W),
      .DEPTH  (2),
      .STORAGE("FLOP")
  ) u_error_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (error_push),
      .s_ready    (error_space),
      .s_data     ({error_conn, error_gen, error_status}),
      .m_valid    (engine_error_valid),
      .m_ready    (engine_error_ready),
      .m_data     (engine_error_data),
      .count      (),
      .almost_full()
  );

  // ==========================================================================
  // DOORBELLS
  // ==========================================================================

  wire db_valid;
  wire db_pop;
  wire [CONN_W-1:0] db_conn;
  wire db_send;
  wire db_recv;
  wire [15:0] db_send_index;
  wire [15:0] db_recv_index;
  wire db_capture_ready;
  wire db_drop;
  wire db_drop_send;
  wire db_drop_recv;

  // ==========================================================================
  // READ COOKIES
  // ==========================================================================

  reg [COOKIES-1:0] ck_busy_reg;
  reg [CONN_W-1:0] ck_conn_reg[0:COOKIES-1];
  reg [`VTR_GEN_W-1:0] ck_gen_reg[0:COOKIES-1];
  reg [COOKIES-1:0] ck_fail_reg;  // an error beat came, drop the rest
  reg [COOKIES-1:0] ck_drop_reg;  // a descriptor found no place, drop the rest
  reg [15:0] ck_index_reg[0:COOKIES-1];  // next descriptor of the read
  reg [3:0] ck_count_reg[0:COOKIES-1];  // descriptors still to come
  reg [COOKIE_W-1:0] ck_free_index;
  reg ck_free_found;

  always @* begin
    ck_free_found = 1'b0;
    ck_free_index = {COOKIE_W{1'b0}};
    for (i = COOKIES - 1; i >= 0; i = i - 1) begin
      if (!ck_busy_reg[i]) begin
        ck_free_found = 1'b1;
        ck_free_index = i[COOKIE_W-1:0];
      end
    end
  end

  // ==========================================================================
  // PARKED RINGS
  // ==========================================================================

  // A ring whose descriptor found its map or cache set full, or the send
  // store empty, is parked instead of being read again at once. Every entry
  // freed in the map, the cache or the send store lets one parked connection
  // go, so a full set costs at most one read again per freed entry.
  localparam UNPARK_W = 8;

  reg                 park_push;
  wire                park_pop;
  wire                park_valid;
  wire [  CONN_W-1:0] park_conn;
  wire                park_ready;
  reg  [UNPARK_W-1:0] unpark_credit_reg;
  wire [         1:0] freed;
  wire                credit_full;

  assign freed = {1'b0, send_free_push};
  assign credit_full = (unpark_credit_reg > {UNPARK_W{1'b1}} - 8'd3);

  always @(posedge clk) begin
    if (rst) begin
      unpark_credit_reg <= {UNPARK_W{1'b0}};
    end else begin
      unpark_credit_reg <= unpark_credit_reg + (credit_full ? {UNPARK_W{1'b0}} : {6'd0, freed}) -
          {{(UNPARK_W - 1) {1'b0}}, park_pop};
    end
  end

  // ==========================================================================
  // ARBITRATION
  // ==========================================================================

  // Take pipeline
  wire                      take_fault_valid;
  wire                      take_fault_ready;
  wire [        CONN_W-1:0] take_fault_conn;
  wire [    `VTR_GEN_W-1:0] take_fault_gen;
  reg                       take_op_valid;
  reg  [`VTR_TAKE_OP_W-1:0] take_op;
  reg  [        SEND_W-1:0] take_slot;
  wire                      take_op_ready;
  wire                      take_answer;
  wire                      take_empty;
  wire [        SEND_W-1:0] take_answer_slot;
  wire [         SEQ_W-1:0] take_bind;
  wire                      take_named;
  wire [         SEQ_W-1:0] take_named_seq;
  wire [         SEQ_W-1:0] bind_copy;
  reg                       take_done_reg;  // the operation waited for has answered

  reg  [               5:0] state_reg;
  reg                       destroy_wait_reg;
  reg  [       COOKIES-1:0] destroy_snap_reg;
  wire [     SRC_COUNT-1:0] request;
  wire [     SRC_COUNT-1:0] grant;
  wire [         SRC_W-1:0] grant_index;
  wire                      grant_valid;
  wire                      accept;

  assign request[SRC_RDATA]      = s_desc_r_valid && !s_desc_r_cookie[7];
  assign request[SRC_RETIRE]     = s_sdesc_retire_valid;
  assign request[SRC_TAKE_FAULT] = take_fault_valid;
  assign request[SRC_TX_FAULT]   = s_tx_fault_valid;
  assign request[SRC_ACK_FAULT]  = s_ack_fault_valid;
  assign request[SRC_RX_FAULT]   = rx_fault_valid;
  assign request[SRC_DB]         = db_valid;
  assign request[SRC_ISSUE]      = fetch_valid && ck_free_found && !send_ar_valid;
  assign request[SRC_CMD]        = s_cmd_valid && !destroy_wait_reg;
  assign request[SRC_UNPARK]     = park_valid && (unpark_credit_reg != {UNPARK_W{1'b0}});

  vtr_rr_arb #(
      .N(SRC_COUNT)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (init_done_reg ? request : {SRC_COUNT{1'b0}}),
      .accept     (accept),
      .lock       (1'b0),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // The take pipeline reads the connection and the beat from the engine's
  // registers, so a new operation starts only once the last one passed to
  // it has been taken.
  assign accept = (state_reg == S_IDLE) && init_done_reg && grant_valid && !take_op_valid;
  assign send_r_ready = accept && grant[SRC_RDATA];
  assign s_sdesc_retire_ready = accept && grant[SRC_RETIRE];
  assign take_fault_ready = accept && grant[SRC_TAKE_FAULT];
  assign s_tx_fault_ready = accept && grant[SRC_TX_FAULT];
  assign s_ack_fault_ready = accept && grant[SRC_ACK_FAULT];
  assign rx_fault_ready = accept && grant[SRC_RX_FAULT];
  assign db_pop = accept && grant[SRC_DB];
  assign fetch_pop = accept && grant[SRC_ISSUE];
  assign s_cmd_ready = accept && grant[SRC_CMD];
  assign park_pop = accept && grant[SRC_UNPARK];

  // ==========================================================================
  // ENGINE REGISTERS
  // ==========================================================================

  reg  [      SRC_W-1:0] op_reg;
  reg  [     CONN_W-1:0] conn_reg;
  reg  [ `VTR_GEN_W-1:0] gen_reg;
  reg  [      SEQ_W-1:0] key_reg;  // sequence, ring index or doorbell index
  reg  [      SEQ_W-1:0] reads_reg;
  reg                    flag_reg;  // take, receive ring or named fault
  reg  [  `VTR_ST_W-1:0] status_reg;
  reg  [            1:0] cmd_op_reg;
  reg  [           63:0] cmd_sq_base_reg;
  reg  [            3:0] cmd_sq_log_reg;
  reg  [           63:0] cmd_rq_base_reg;
  reg  [            3:0] cmd_rq_log_reg;
  reg  [  `VTR_CQ_W-1:0] cmd_send_cq_reg;
  reg  [  `VTR_CQ_W-1:0] cmd_recv_cq_reg;
  reg  [          511:0] beat_reg;
  reg  [   COOKIE_W-1:0] cookie_reg;
  reg                    beat_last_reg;
  reg                    beat_error_reg;
  reg  [     SEND_W-1:0] ptr_reg;  // send slot to complete
  reg                    cqe_mode_reg;  // completions are written during the walk
  reg  [            5:0] ret_state_reg;  // where a descriptor completion returns to
  reg  [            5:0] walk_ret_reg;
  reg  [SEND_WORD_W-1:0] word_reg;
  reg  [           15:0] ck_index_work;
  reg  [            3:0] ck_count_work;
  reg                    ck_fail_work;
  reg                    ck_drop_work;

  // Queue state fields
  reg                    q_valid;
  reg                    q_error;
  reg  [ `VTR_GEN_W-1:0] q_gen;
  reg  [            3:0] q_sq_log;
  reg  [            3:0] q_rq_log;
  reg  [  `VTR_CQ_W-1:0] q_send_cq;
  reg  [  `VTR_CQ_W-1:0] q_recv_cq;
  reg  [           63:0] q_sq_base;
  reg  [           63:0] q_rq_base;
  reg  [      SEQ_W-1:0] q_sq_prod;
  reg  [      SEQ_W-1:0] q_sq_fetch;
  reg  [      SEQ_W-1:0] q_sq_done;
  reg  [      SEQ_W-1:0] q_rq_prod;
  reg  [      SEQ_W-1:0] q_rq_done;
  reg  [      SEQ_W-1:0] q_bind;  // read from the take pipeline's copy
  reg  [      SEQ_W-1:0] q_retire;
  reg                    q_sq_busy;
  reg                    q_queued;
  reg                    q_err_named;
  reg  [      SEQ_W-1:0] q_err_seq;
  reg  [  `VTR_ST_W-1:0] q_err_status;
  reg                    q_sq_parked;  // waits for a freed entry before reading again
  reg                    q_park_queued;  // waits in the park queue
  reg  [      SEQ_W-1:0] q_acked;  // end of the newest retire request
  reg  [      SEQ_W-1:0] q_read_credit;  // READs answered, not yet retired
  reg  [      SEQ_W-1:0] q_swept;  // read work freed past a held READ up to here
  reg  [            3:0] q_sq_fail_mask;  // descriptors of one block whose read failed once
  reg  [      SEQ_W-1:0] q_sq_fail_index;  // that block, and the descriptor named below
  reg                    q_sq_fail_host;  // the named descriptor completes with HOST_ERROR

  wire                   live;
  assign live = q_valid && (q_gen == gen_reg);

  // FETCH NEED
  wire [SEQ_W-1:0] sq_held;
  wire             sq_need;

  assign sq_held = q_sq_fetch - q_sq_done;
  assign sq_need = q_valid && !q_sq_busy && !q_sq_parked && (q_sq_fetch != q_sq_prod) &&
      (q_error || (sq_held < {9'd0, cfg_send_credit}));

  // DOORBELL RULE
  reg              db_recv_reg;
  reg  [SEQ_W-1:0] db_send_index_reg;
  reg  [SEQ_W-1:0] db_recv_index_reg;
  reg              ignore_extra_reg;  // a second doorbell dropped by a create
  wire [SEQ_W-1:0] db_send_span;
  wire [SEQ_W-1:0] db_recv_span;
  wire             db_send_take;
  wire             db_recv_take;

  assign db_send_span = db_send_index_reg - q_sq_done;
  assign db_recv_span = db_recv_index_reg - q_rq_done;
  assign db_send_take = q_valid && ((q_sq_prod - q_sq_done) <= db_send_span) &&
      ({1'b0, db_send_span} <= (17'd1 << q_sq_log));
  assign db_recv_take = q_valid && ((q_rq_prod - q_rq_done) <= db_recv_span) &&
      ({1'b0, db_recv_span} <= (17'd1 << q_rq_log));

  // FETCH SIZE
  // The read stops at the next 256-byte boundary of the ring and at the ring
  // end, which also keeps it inside one 4 KiB page.
  reg  [      3:0] is_avail_reg;
  reg  [      3:0] is_room_reg;
  reg  [      3:0] is_align_reg;
  reg  [      3:0] is_end_reg;
  reg  [SEQ_W-1:0] is_slot_reg;
  wire [SEQ_W-1:0] is_mask;
  wire [SEQ_W-1:0] is_slot;
  wire [     16:0] is_to_end;
  wire [SEQ_W-1:0] is_avail;
  wire [SEQ_W-1:0] is_room;
  wire [      3:0] is_per_read;
  wire [      3:0] is_count;
  wire [      3:0] is_min_a;
  wire [      3:0] is_min_b;

  function [3:0] clip8;
    input [16:0] value;
    begin
      clip8 = (value > 17'd8) ? 4'd8 : value[3:0];
    end
  endfunction

  assign is_mask = ~({SEQ_W{1'b1}} << q_sq_log);
  assign is_slot = q_sq_fetch & is_mask;
  assign is_to_end = (17'd1 << q_sq_log) - {1'b0, is_slot};
  assign is_avail = q_sq_prod - q_sq_fetch;
  assign is_room = {9'd0, cfg_send_credit} - sq_held;
  assign is_per_read = 4'd4 - {2'd0, q_sq_fetch[1:0]};
  assign is_min_a = (is_avail_reg < is_room_reg) ? is_avail_reg : is_room_reg;
  assign is_min_b = (is_align_reg < is_end_reg) ? is_align_reg : is_end_reg;
  assign is_count = (is_min_a < is_min_b) ? is_min_a : is_min_b;

  // READ BEAT
  wire [SEND_WORD_W-1:0] beat_send_word;

  assign beat_send_word = {
    ck_index_work,
    beat_reg[`VTR_SDESC_WR_ID],
    beat_reg[`VTR_SDESC_LENGTH],
    beat_reg[`VTR_SDESC_FLAGS],
    beat_reg[`VTR_SDESC_OPCODE]
  };

  // A descriptor whose read failed once is read again alone, and that read
  // completes it whatever the host returns.
  wire [3:0] beat_bit;
  wire       beat_retried;
  wire       beat_host;

  assign beat_bit = 4'd1 << ck_index_work[1:0];
  assign beat_retried = ((q_sq_fail_mask & beat_bit) != 4'd0) &&
      (ck_index_work[SEQ_W-1:2] == q_sq_fail_index[SEQ_W-1:2]);
  assign beat_host = q_sq_fail_host && (ck_index_work == q_sq_fail_index);

  wire signaled_or_error;
  assign signaled_or_error = (status_reg != `VTR_ST_SUCCESS) ||
      word_reg[SW_FLAGS+`VTR_SDESC_FLAG_SIGNALED];

  // A retire limit behind the current one or past the bound messages is
  // ignored, so a stale request never starts a walk round the sequence space.
  wire [SEQ_W-1:0] limit_span;
  wire             limit_ahead;
  assign limit_span  = key_reg - q_retire;
  assign limit_ahead = (limit_span <= q_bind - q_retire) && (limit_span >= q_acked - q_retire);

  // The sweep behind a held READ resumes where the previous one ended, so a
  // message is looked up by it at most once per hold.
  wire sweep_resume;
  assign sweep_resume = (q_swept != q_retire) && (q_swept - q_retire <= q_acked - q_retire);

  wire [`VTR_ST_W-1:0] walk_status;
  assign walk_status = (q_err_named && q_retire == q_err_seq) ? q_err_status : `VTR_ST_FLUSHED;

  // RETIRE STREAM
  // A retire sends one map operation a cycle from the retire sequence up to
  // the limit. The map decides each removal in order against the READ
  // credit, and a READ kept for want of credit cancels the operations
  // behind it, so the walk stops there.
  localparam RT_COUNT_W = 4;

  reg  [     SEQ_W-1:0] rt_issue_reg;  // next sequence to send to the map
  reg                   rt_stop_reg;  // a READ was kept, send no more
  reg                   rt_halt_reg;  // its answer came, ignore the rest
  reg  [RT_COUNT_W-1:0] rt_count_reg;  // operations not yet finished
  reg                   rt_load_reg;  // send store read in this cycle
  reg                   rt_data_reg;  // send store word valid
  reg  [    SEND_W-1:0] rt_load_slot_reg;
  reg  [    SEND_W-1:0] rt_data_slot_reg;
  wire                  rt_issue;
  wire                  rt_finish_answer;
  wire                  rt_finish_data;
  wire [           4:0] rt_room;

  // The CQE queue must take every completion of the stream at once, so an
  // operation starts only while the queue has room for it and for every
  // one ahead of it.
  assign rt_room = {{(5 - CQE_COUNT_W) {1'b0}}, cqe_count} + {1'b0, rt_count_reg} +
      {4'd0, cqe_push};
  assign rt_issue = (state_reg == S_RT_STREAM) && !rt_stop_reg && !rt_halt_reg &&
      (rt_issue_reg != q_acked) && (rt_room < CQE_DEPTH) && (!map_valid || map_ready);
  assign rt_finish_answer = (state_reg == S_RT_STREAM) && map_done &&
      (rt_halt_reg || !map_hit || !map_removed || map_hit_ptr >= SEND_SLOTS[PTR_W-1:0]);
  assign rt_finish_data = rt_data_reg;

  // ==========================================================================
  // ENGINE
  // ==========================================================================

  always @(posedge clk) begin
    qs_en            <= 1'b0;
    qs_we            <= 1'b0;
    send_en          <= 1'b0;
    send_we          <= 1'b0;
    send_free_push   <= 1'b0;
    send_free_pop    <= 1'b0;
    read_free_push   <= 1'b0;
    fetch_push       <= 1'b0;
    park_push        <= 1'b0;
    map_valid        <= map_valid && !map_ready;
    take_op_valid    <= take_op_valid && !take_op_ready;
    recv_valid       <= recv_valid && !recv_ready;
    cqe_push         <= cqe_push && !cqe_space;
    error_push       <= error_push && !error_space;
    db_ignored       <= 1'b0;
    m_cmd_done_valid <= 1'b0;
    ring_valid       <= 1'b0;

    if (rst) begin
      state_reg        <= S_IDLE;
      send_ar_valid    <= 1'b0;
      ck_busy_reg      <= {COOKIES{1'b0}};
      destroy_wait_reg <= 1'b0;
      ignore_extra_reg <= 1'b0;
      map_valid        <= 1'b0;
      take_op_valid    <= 1'b0;
      take_done_reg    <= 1'b0;
      recv_valid       <= 1'b0;
      cqe_push         <= 1'b0;
      error_push       <= 1'b0;
      rt_stop_reg      <= 1'b0;
      rt_halt_reg      <= 1'b0;
    end else begin
      if (take_answer) begin
        take_done_reg <= 1'b1;
      end
      if (send_ar_valid && send_ar_ready) begin
        send_ar_valid <= 1'b0;
      end

      case (state_reg)

        // ACCEPT
        S_IDLE: begin
          if (accept) begin
            op_reg <= grant_index;
            state_reg <= S_QRD;
            flag_reg <= 1'b0;
            report_reg <= 1'b0;
            case (grant_index)
              SRC_RDATA[SRC_W-1:0]: begin
                conn_reg       <= ck_conn_reg[s_desc_r_cookie[COOKIE_W-1:0]];
                gen_reg        <= ck_gen_reg[s_desc_r_cookie[COOKIE_W-1:0]];
                cookie_reg     <= s_desc_r_cookie[COOKIE_W-1:0];
                beat_reg       <= s_desc_r_data;
                beat_last_reg  <= s_desc_r_last;
                beat_error_reg <= s_desc_r_error;
                ck_index_work  <= ck_index_reg[s_desc_r_cookie[COOKIE_W-1:0]];
                ck_count_work  <= ck_count_reg[s_desc_r_cookie[COOKIE_W-1:0]];
                ck_fail_work   <= ck_fail_reg[s_desc_r_cookie[COOKIE_W-1:0]];
                ck_drop_work   <= ck_drop_reg[s_desc_r_cookie[COOKIE_W-1:0]];
              end
              SRC_RETIRE[SRC_W-1:0]: begin
                conn_reg  <= s_sdesc_retire_conn;
                gen_reg   <= s_sdesc_retire_gen;
                key_reg   <= s_sdesc_retire_seq + s_sdesc_retire_count;
                reads_reg <= s_sdesc_retire_reads;
              end
              SRC_TAKE_FAULT[SRC_W-1:0]: begin
                conn_reg   <= take_fault_conn;
                gen_reg    <= take_fault_gen;
                status_reg <= `VTR_ST_LENGTH;
              end
              SRC_TX_FAULT[SRC_W-1:0]: begin
                conn_reg   <= s_tx_fault_conn;
                gen_reg    <= s_tx_fault_gen;
                key_reg    <= s_tx_fault_seq;
                status_reg <= s_tx_fault_status;
                flag_reg   <= 1'b1;
              end
              SRC_ACK_FAULT[SRC_W-1:0]: begin
                conn_reg   <= s_ack_fault_conn;
                gen_reg    <= s_ack_fault_gen;
                key_reg    <= s_ack_fault_seq;
                status_reg <= s_ack_fault_status;
                flag_reg   <= 1'b1;
              end
              SRC_RX_FAULT[SRC_W-1:0]: begin
                conn_reg   <= rx_fault_conn;
                gen_reg    <= rx_fault_gen;
                status_reg <= rx_fault_status;
                report_reg <= rx_fault_fetch;
              end
              SRC_DB[SRC_W-1:0]: begin
                conn_reg    <= db_conn;
                flag_reg    <= db_send;
                db_recv_reg <= db_recv;
              end
              SRC_ISSUE[SRC_W-1:0]: begin
                conn_reg <= fetch_conn;
              end
              SRC_UNPARK[SRC_W-1:0]: begin
                conn_reg <= park_conn;
              end
              default: begin
                conn_reg        <= s_cmd_conn;
                gen_reg         <= s_cmd_gen;
                cmd_op_reg      <= s_cmd_op;
                cmd_sq_base_reg <= s_cmd_sq_base;
                cmd_sq_log_reg  <= s_cmd_sq_log;
                cmd_rq_base_reg <= s_cmd_rq_base;
                cmd_rq_log_reg  <= s_cmd_rq_log;
                cmd_send_cq_reg <= s_cmd_send_cq;
                cmd_recv_cq_reg <= s_cmd_recv_cq;
                status_reg      <= `VTR_ST_FLUSHED;
              end
            endcase
          end
        end

        // QUEUE STATE READ
        S_QRD: begin
          qs_en             <= 1'b1;
          qs_addr           <= conn_reg;
          db_send_index_reg <= db_send_index;
          db_recv_index_reg <= db_recv_index;
          state_reg         <= S_QGET;
        end

        S_QGET: begin
          if (!qs_en) begin
            q_valid         <= qs_rdata[Q_VALID];
            q_error         <= qs_rdata[Q_ERROR];
            q_gen           <= qs_rdata[Q_GEN+:8];
            q_sq_log        <= qs_rdata[Q_SQ_LOG+:4];
            q_rq_log        <= qs_rdata[Q_RQ_LOG+:4];
            q_send_cq       <= qs_rdata[Q_SEND_CQ+:10];
            q_recv_cq       <= qs_rdata[Q_RECV_CQ+:10];
            q_sq_base       <= qs_rdata[Q_SQ_BASE+:64];
            q_rq_base       <= qs_rdata[Q_RQ_BASE+:64];
            q_sq_prod       <= qs_rdata[Q_SQ_PROD+:16];
            q_sq_fetch      <= qs_rdata[Q_SQ_FETCH+:16];
            q_sq_done       <= qs_rdata[Q_SQ_DONE+:16];
            q_rq_prod       <= qs_rdata[Q_RQ_PROD+:16];
            q_rq_done       <= recv_rq_done;
            q_bind          <= bind_copy;
            q_retire        <= qs_rdata[Q_RETIRE+:16];
            q_sq_busy       <= qs_rdata[Q_SQ_BUSY];
            q_queued        <= qs_rdata[Q_QUEUED];
            q_err_named     <= qs_rdata[Q_ERR_NAMED];
            q_err_seq       <= qs_rdata[Q_ERR_SEQ+:16];
            q_err_status    <= qs_rdata[Q_ERR_STATUS+:8];
            q_sq_parked     <= qs_rdata[Q_SQ_PARKED];
            q_park_queued   <= qs_rdata[Q_PARK_QUEUED];
            q_acked         <= qs_rdata[Q_ACKED+:16];
            q_read_credit   <= qs_rdata[Q_READ_CREDIT+:16];
            q_swept         <= qs_rdata[Q_SWEPT+:16];
            q_sq_fail_mask  <= qs_rdata[Q_SQ_FAIL_MASK+:4];
            q_sq_fail_index <= qs_rdata[Q_SQ_FAIL_INDEX+:16];
            q_sq_fail_host  <= qs_rdata[Q_SQ_FAIL_HOST];
            case (op_reg)
              SRC_RDATA[SRC_W-1:0]:      state_reg <= S_RD_BEAT;
              SRC_RETIRE[SRC_W-1:0]:     state_reg <= S_RT_LIMIT;
              SRC_TAKE_FAULT[SRC_W-1:0]: state_reg <= S_FAULT;
              SRC_TX_FAULT[SRC_W-1:0]:   state_reg <= S_FAULT;
              SRC_ACK_FAULT[SRC_W-1:0]:  state_reg <= S_FAULT;
              SRC_RX_FAULT[SRC_W-1:0]:   state_reg <= S_FAULT;
              SRC_DB[SRC_W-1:0]:         state_reg <= S_DB;
              SRC_ISSUE[SRC_W-1:0]:      state_reg <= S_IS_COUNT;
              SRC_UNPARK[SRC_W-1:0]:     state_reg <= S_UNPARK;
              default:                   state_reg <= S_CMD;
            endcase
          end
        end

        // DOORBELL
        S_DB: begin
          if (flag_reg) begin
            if (db_send_take) begin
              q_sq_prod <= db_send_index_reg;
            end else begin
              db_ignored <= 1'b1;
            end
          end
          state_reg <= S_DB_RECV;
        end

        S_DB_RECV: begin
          if (db_recv_reg) begin
            if (db_recv_take) begin
              q_rq_prod  <= db_recv_index_reg;
              ring_valid <= 1'b1;
              ring_code  <= RING_PROD;
              ring_gen   <= q_gen;
              ring_index <= db_recv_index_reg;
            end else begin
              db_ignored <= 1'b1;
            end
          end
          state_reg <= S_QWR;
        end

        // UNPARK
        S_UNPARK: begin
          q_sq_parked   <= 1'b0;
          q_park_queued <= 1'b0;
          state_reg     <= S_QWR;
        end

        // FETCH ISSUE
        S_IS_COUNT: begin
          q_queued     <= 1'b0;
          is_avail_reg <= clip8({1'b0, is_avail});
          is_room_reg  <= q_error ? 4'd8 : clip8({1'b0, is_room});
          is_align_reg <= (q_sq_fail_mask != 4'd0) ? 4'd1 : is_per_read;
          is_end_reg   <= clip8(is_to_end);
          is_slot_reg  <= is_slot;
          state_reg    <= sq_need ? S_IS_ISSUE : S_QWR;
        end

        S_IS_ISSUE: begin
          send_ar_valid <= 1'b1;
          send_ar_cookie <= {{(8 - COOKIE_W) {1'b0}}, ck_free_index};
          ck_busy_reg[ck_free_index] <= 1'b1;
          ck_conn_reg[ck_free_index] <= conn_reg;
          ck_gen_reg[ck_free_index] <= q_gen;
          ck_fail_reg[ck_free_index] <= 1'b0;
          ck_drop_reg[ck_free_index] <= 1'b0;
          ck_count_reg[ck_free_index] <= is_count;
          send_ar_addr <= q_sq_base + {42'd0, is_slot_reg, 6'd0};
          send_ar_bytes <= {is_count[2:0], 6'd0};
          ck_index_reg[ck_free_index] <= q_sq_fetch;
          q_sq_fetch <= q_sq_fetch + {12'd0, is_count};
          q_sq_busy <= 1'b1;
          state_reg <= S_QWR;
        end

        // READ DATA
        // An error beat after a dropped descriptor still moves the connection
        // to error, although its data would have been dropped anyway.
        S_RD_BEAT: begin
          if (!live || ck_count_work == 4'd0) begin
            state_reg <= S_RD_END;
          end else if (ck_fail_work || (ck_drop_work && !beat_error_reg)) begin
            if (ck_fail_work && beat_error_reg) begin
              q_sq_fail_mask <= q_sq_fail_mask | beat_bit;
            end
            ck_index_work <= ck_index_work + 1'b1;
            ck_count_work <= ck_count_work - 1'b1;
            state_reg     <= S_RD_END;
          end else if (beat_error_reg && !beat_retried) begin
            ck_fail_work <= 1'b1;
            if (!ck_drop_work) begin
              q_sq_fetch <= ck_index_work;
            end
            if (!q_sq_fail_host) begin
              q_sq_fail_index <= ck_index_work;
            end
            q_sq_fail_mask <= q_sq_fail_mask | beat_bit;
            ck_index_work  <= ck_index_work + 1'b1;
            ck_count_work  <= ck_count_work - 1'b1;
            if (q_error) begin
              state_reg <= S_RD_END;
            end else begin
              q_sq_fail_host <= 1'b1;
              status_reg     <= `VTR_ST_HOST_ERROR;
              flag_reg       <= 1'b0;
              report_reg     <= 1'b1;
              cqe_mode_reg   <= 1'b1;
              walk_ret_reg   <= S_RD_END;
              state_reg      <= S_WK_HOLD;
            end
          end else if (q_error) begin
            // A second failed read leaves only the ring index to report.
            word_reg <= beat_error_reg ? {ck_index_work, {(SEND_WORD_W - SEQ_W) {1'b0}}} :
                beat_send_word;
            status_reg <= beat_host ? `VTR_ST_HOST_ERROR : `VTR_ST_FLUSHED;
            if (beat_retried) begin
              q_sq_fail_mask <= q_sq_fail_mask & ~beat_bit;
            end
            if (beat_host) begin
              q_sq_fail_host <= 1'b0;
            end
            state_reg <= S_RD_FLUSH;
          end else if (!send_free_valid) begin
            ck_drop_work  <= 1'b1;
            q_sq_fetch    <= ck_index_work;
            q_sq_parked   <= 1'b1;
            q_park_queued <= 1'b1;
            park_push     <= !q_park_queued;
            ck_index_work <= ck_index_work + 1'b1;
            ck_count_work <= ck_count_work - 1'b1;
            state_reg     <= S_RD_END;
          end else if (!take_op_valid) begin
            take_op_valid <= 1'b1;
            take_op       <= `VTR_TAKE_OP_APPEND;
            take_slot     <= send_free_head;
            send_en       <= 1'b1;
            send_we       <= 1'b1;
            send_addr     <= send_free_head;
            send_wdata    <= beat_send_word;
            send_free_pop <= 1'b1;
            ck_index_work <= ck_index_work + 1'b1;
            ck_count_work <= ck_count_work - 1'b1;
            state_reg     <= S_RD_END;
          end
        end

        // Flushed on arrival: the descriptor completes at once.
        S_RD_FLUSH: begin
          if (!cqe_push) begin
            cqe_push <= 1'b1;
            cqe_data <= {
              conn_reg,
              q_gen,
              q_send_cq,
              1'b0,
              word_reg[SW_OPCODE+:8],
              status_reg,
              word_reg[SW_WR_ID+:64],
              word_reg[SW_LENGTH+:32],
              ck_index_work
            };
            q_sq_done <= q_sq_done + 1'b1;
            ck_index_work <= ck_index_work + 1'b1;
            ck_count_work <= ck_count_work - 1'b1;
            state_reg <= S_RD_END;
          end
        end

        S_RD_END: begin
          ck_index_reg[cookie_reg] <= ck_index_work;
          ck_count_reg[cookie_reg] <= ck_count_work;
          ck_fail_reg[cookie_reg]  <= ck_fail_work;
          ck_drop_reg[cookie_reg]  <= ck_drop_work;
          if (beat_last_reg) begin
            ck_busy_reg[cookie_reg] <= 1'b0;
            if (live) begin
              q_sq_busy <= 1'b0;
            end
          end
          state_reg <= live ? S_QWR : S_IDLE;
        end

        // RETIRE
        // Messages retire in order up to the newest limit. A READ without
        // credit stops the walk and keeps its map entry, and a later request
        // that brings credit starts the walk again. Before the engine lets go,
        // the read work items behind the held READ and inside the limit are
        // freed, because their slots may be what the peer needs to answer
        // that READ.
        S_RT_LIMIT: begin
          if (!live || q_error) begin
            state_reg <= live ? S_QWR : S_IDLE;
          end else begin
            q_read_credit <= q_read_credit + reads_reg;
            if (limit_ahead) begin
              q_acked <= key_reg;
            end
            rt_issue_reg <= q_retire;
            rt_stop_reg  <= 1'b0;
            rt_halt_reg  <= 1'b0;
            state_reg    <= S_RT_STREAM;
          end
        end

        S_RT_STREAM: begin
          if (rt_issue) begin
            map_valid    <= 1'b1;
            map_code     <= MAP_RETIRE;
            map_key      <= rt_issue_reg;
            rt_issue_reg <= rt_issue_reg + 1'b1;
          end
          if (map_compare_read) begin
            q_read_credit <= q_read_credit - 1'b1;
          end
          if (map_compare_held) begin
            rt_stop_reg <= 1'b1;
          end

          // Answers in sequence order
          if (map_done && !rt_halt_reg) begin
            if (!map_hit) begin
              q_retire <= q_retire + 1'b1;
              if (q_swept == q_retire) begin
                q_swept <= q_retire + 1'b1;
              end
            end else if (!map_removed) begin
              rt_halt_reg <= 1'b1;
            end else begin
              q_retire <= q_retire + 1'b1;
              if (q_swept == q_retire) begin
                q_swept <= q_retire + 1'b1;
              end
              if (map_hit_ptr >= SEND_SLOTS[PTR_W-1:0]) begin
                read_free_push <= 1'b1;
                read_free_slot <= map_hit_ptr[READ_W-1:0] - SEND_SLOTS[READ_W-1:0];
              end else begin
                send_en          <= 1'b1;
                send_addr        <= map_hit_ptr[SEND_W-1:0];
                rt_load_slot_reg <= map_hit_ptr[SEND_W-1:0];
              end
            end
          end

          // Completion from the send store word
          if (rt_data_reg) begin
            cqe_push <= send_rdata[SW_FLAGS+`VTR_SDESC_FLAG_SIGNALED];
            cqe_data <= {
              conn_reg,
              q_gen,
              q_send_cq,
              1'b0,
              send_rdata[SW_OPCODE+:8],
              `VTR_ST_SUCCESS,
              send_rdata[SW_WR_ID+:64],
              send_rdata[SW_LENGTH+:32],
              send_rdata[SW_RING+:16]
            };
            send_free_push <= 1'b1;
            send_free_slot <= rt_data_slot_reg;
            q_sq_done <= q_sq_done + 1'b1;
          end

          // A held READ leaves the read work behind it to the sweep
          if ((rt_stop_reg || rt_halt_reg || rt_issue_reg == q_acked) && rt_count_reg == 0 &&
              !rt_issue) begin
            if (rt_halt_reg) begin
              key_reg   <= sweep_resume ? q_swept : q_retire + 1'b1;
              state_reg <= S_RT_SWEEP;
            end else begin
              state_reg <= S_QWR;
            end
          end
        end

        // Send descriptors and READs found here stay in the map for the
        // in-order walk, and the entries of freed read work are removed, so
        // that walk finds no entry and steps over them.
        S_RT_SWEEP: begin
          if (key_reg == q_acked) begin
            q_swept   <= q_acked;
            state_reg <= S_QWR;
          end else begin
            map_valid <= 1'b1;
            map_code  <= MAP_FIND;
            map_key   <= key_reg;
            state_reg <= S_RT_SWEEP_WAIT;
          end
        end

        S_RT_SWEEP_WAIT: begin
          if (map_done) begin
            if (map_hit && map_hit_ptr >= SEND_SLOTS[PTR_W-1:0]) begin
              map_valid      <= 1'b1;
              map_code       <= MAP_REMOVE;
              read_free_push <= 1'b1;
              read_free_slot <= map_hit_ptr[READ_W-1:0] - SEND_SLOTS[READ_W-1:0];
              state_reg      <= S_RT_SWEEP_FREE;
            end else begin
              key_reg   <= key_reg + 1'b1;
              state_reg <= S_RT_SWEEP;
            end
          end
        end

        S_RT_SWEEP_FREE: begin
          if (map_done) begin
            key_reg   <= key_reg + 1'b1;
            state_reg <= S_RT_SWEEP;
          end
        end

        // SEND DESCRIPTOR COMPLETION
        S_SD_READ: begin
          send_en   <= 1'b1;
          send_addr <= ptr_reg[SEND_W-1:0];
          state_reg <= S_SD_GET;
        end

        S_SD_GET: begin
          if (!send_en) begin
            word_reg  <= send_rdata;
            state_reg <= S_SD_DONE;
          end
        end

        S_SD_DONE: begin
          if (!cqe_push) begin
            cqe_push <= cqe_mode_reg && signaled_or_error;
            cqe_data <= {
              conn_reg,
              q_gen,
              q_send_cq,
              1'b0,
              word_reg[SW_OPCODE+:8],
              status_reg,
              word_reg[SW_WR_ID+:64],
              word_reg[SW_LENGTH+:32],
              word_reg[SW_RING+:16]
            };
            send_free_push <= 1'b1;
            send_free_slot <= ptr_reg[SEND_W-1:0];
            q_sq_done <= q_sq_done + 1'b1;
            state_reg <= ret_state_reg;
          end
        end

        // FAULTS
        S_FAULT: begin
          if (!live || q_error) begin
            state_reg <= S_IDLE;
          end else begin
            cqe_mode_reg <= 1'b1;
            walk_ret_reg <= S_QWR;
            state_reg    <= S_WK_HOLD;
          end
        end

        // The take pipeline gives the bind sequence and stops taking for the
        // connection. A malformed descriptor it bound before the hold is the
        // fault that counts, and it was reported there.
        S_WK_HOLD: begin
          if (!take_op_valid) begin
            take_op_valid <= 1'b1;
            take_op       <= `VTR_TAKE_OP_HOLD;
            take_done_reg <= 1'b0;
            state_reg     <= S_WK_HOLD_WAIT;
          end
        end

        S_WK_HOLD_WAIT: begin
          if (take_done_reg) begin
            q_bind <= take_bind;
            if (take_named) begin
              flag_reg       <= 1'b1;
              key_reg        <= take_named_seq;
              status_reg     <= `VTR_ST_LENGTH;
              report_reg     <= 1'b0;
              q_sq_fail_host <= 1'b0;
            end
            state_reg <= S_ERROR;
          end
        end

        // Error found here is reported on m_error. A destroy walks with no
        // completions and keeps the connection out of error.
        S_ERROR: begin
          if (!cqe_mode_reg) begin
            state_reg <= S_WK_MSG;
          end else if (!report_reg || !error_push) begin
            error_push   <= report_reg;
            error_conn   <= conn_reg;
            error_gen    <= q_gen;
            error_status <= status_reg;
            q_error      <= 1'b1;
            q_err_named  <= flag_reg;
            q_err_seq    <= key_reg;
            q_err_status <= status_reg;
            state_reg    <= S_WK_MSG;
          end
        end

        // COMMANDS
        S_CMD: begin
          case (cmd_op_reg)
            CMD_CREATE: begin
              take_op_valid    <= 1'b1;
              take_op          <= `VTR_TAKE_OP_CREATE;
              take_done_reg    <= 1'b0;
              q_valid          <= 1'b1;
              q_error          <= 1'b0;
              q_gen            <= gen_reg;
              q_sq_log         <= cmd_sq_log_reg;
              q_rq_log         <= cmd_rq_log_reg;
              q_send_cq        <= cmd_send_cq_reg;
              q_recv_cq        <= cmd_recv_cq_reg;
              q_sq_base        <= cmd_sq_base_reg;
              q_rq_base        <= cmd_rq_base_reg;
              q_sq_prod        <= 16'd0;
              q_sq_fetch       <= 16'd0;
              q_sq_done        <= 16'd0;
              q_rq_prod        <= 16'd0;
              q_bind           <= 16'd0;
              q_retire         <= 16'd0;
              q_sq_busy        <= 1'b0;
              q_err_named      <= 1'b0;
              q_err_seq        <= 16'd0;
              q_err_status     <= 8'd0;
              q_sq_parked      <= 1'b0;
              q_acked          <= 16'd0;
              q_read_credit    <= 16'd0;
              q_swept          <= 16'd0;
              q_sq_fail_mask   <= 4'd0;
              q_sq_fail_index  <= 16'd0;
              q_sq_fail_host   <= 1'b0;
              db_ignored       <= db_drop_send || db_drop_recv;
              ignore_extra_reg <= db_drop_send && db_drop_recv;
              recv_valid       <= 1'b1;
              recv_code        <= RECV_CLEAR;
              recv_seq         <= 16'd0;
              ring_valid       <= 1'b1;
              ring_code        <= RING_CREATE;
              ring_gen         <= gen_reg;
              state_reg        <= S_CMD_CLEAR;
            end
            CMD_DESTROY: begin
              if (!q_valid) begin
                m_cmd_done_valid  <= 1'b1;
                m_cmd_done_status <= 2'd1;
                state_reg         <= S_IDLE;
              end else begin
                gen_reg      <= q_gen;
                cqe_mode_reg <= 1'b0;
                walk_ret_reg <= S_QWR;
                state_reg    <= S_WK_HOLD;
              end
            end
            CMD_ERROR: begin
              if (!q_valid) begin
                m_cmd_done_valid  <= 1'b1;
                m_cmd_done_status <= 2'd1;
                state_reg         <= S_IDLE;
              end else if (q_error) begin
                m_cmd_done_valid  <= 1'b1;
                m_cmd_done_status <= 2'd0;
                state_reg         <= S_IDLE;
              end else begin
                cqe_mode_reg <= 1'b1;
                walk_ret_reg <= S_QWR;
                state_reg    <= S_WK_HOLD;
              end
            end
            default: begin
              m_cmd_done_valid  <= 1'b1;
              m_cmd_done_status <= 2'd1;
              state_reg         <= S_IDLE;
            end
          endcase
        end

        // WALK
        // Bound messages first, then unbound send descriptors, activated read
        // work and cached receive descriptors, each in ring order. A walk
        // stops at the first missing entry, which is still being read.
        S_WK_MSG: begin
          if (q_retire == q_bind) begin
            state_reg <= S_WK_SQ;
          end else begin
            map_valid <= 1'b1;
            map_code  <= MAP_REMOVE;
            map_key   <= q_retire;
            state_reg <= S_WK_MSG_WAIT;
          end
        end

        S_WK_MSG_WAIT: begin
          if (map_done) begin
            ptr_reg  <= map_hit_ptr[SEND_W-1:0];
            q_retire <= q_retire + 1'b1;
            if (!map_hit) begin
              state_reg <= S_WK_MSG;
            end else if (map_hit_ptr >= SEND_SLOTS[PTR_W-1:0]) begin
              read_free_push <= 1'b1;
              read_free_slot <= map_hit_ptr[READ_W-1:0] - SEND_SLOTS[READ_W-1:0];
              state_reg      <= S_WK_MSG;
            end else begin
              status_reg    <= walk_status;
              ret_state_reg <= S_WK_MSG;
              state_reg     <= S_SD_READ;
            end
          end
        end

        S_WK_SQ: begin
          if (!take_op_valid) begin
            take_op_valid <= 1'b1;
            take_op       <= `VTR_TAKE_OP_POP_SEND;
            take_done_reg <= 1'b0;
            state_reg     <= S_WK_SQ_WAIT;
          end
        end

        S_WK_SQ_WAIT: begin
          if (take_done_reg) begin
            ptr_reg <= take_answer_slot;
            if (take_empty) begin
              state_reg <= S_WK_ACT;
            end else begin
              status_reg    <= `VTR_ST_FLUSHED;
              ret_state_reg <= S_WK_SQ;
              state_reg     <= S_SD_READ;
            end
          end
        end

        S_WK_ACT: begin
          if (!take_op_valid) begin
            take_op_valid <= 1'b1;
            take_op       <= `VTR_TAKE_OP_POP_READ;
            take_done_reg <= 1'b0;
            state_reg     <= S_WK_ACT_WAIT;
          end
        end

        S_WK_ACT_WAIT: begin
          if (take_done_reg) begin
            if (take_empty) begin
              state_reg <= S_WK_RQ;
            end else begin
              read_free_push <= 1'b1;
              read_free_slot <= take_answer_slot[READ_W-1:0];
              state_reg      <= S_WK_ACT;
            end
          end
        end

        // The receive fetch closes the ring or turns it to flushing before
        // the walk, and the walk stops at the first descriptor not cached.
        S_WK_RQ: begin
          recv_valid <= 1'b1;
          recv_code <= RECV_WALK;
          recv_seq <= q_rq_prod;
          ring_valid <= 1'b1;
          ring_code  <= (op_reg == SRC_CMD[SRC_W-1:0] && cmd_op_reg == CMD_DESTROY) ?
              RING_DESTROY : RING_ERROR;
          ring_gen <= q_gen;
          state_reg <= S_WK_RQ_WAIT;
        end

        S_WK_RQ_WAIT: begin
          if (recv_done) begin
            state_reg <= S_WK_END;
          end
        end

        S_WK_END: begin
          if (op_reg == SRC_CMD[SRC_W-1:0]) begin
            if (cmd_op_reg == CMD_DESTROY) begin
              q_valid          <= 1'b0;
              q_error          <= 1'b0;
              q_acked          <= q_retire;
              q_read_credit    <= 16'd0;
              q_swept          <= q_retire;
              destroy_wait_reg <= 1'b1;
            end else begin
              m_cmd_done_valid  <= 1'b1;
              m_cmd_done_status <= 2'd0;
            end
          end
          // A connection in error flushes what it reads at once, so it must
          // not wait for a freed entry. Its park queue entry stays.
          q_sq_parked <= 1'b0;
          state_reg   <= walk_ret_reg;
        end

        // The create completes once the receive done index and the take
        // state are cleared, so a query or lookup after it never sees the
        // old incarnation.
        S_CMD_CLEAR: begin
          if (recv_done) begin
            state_reg <= S_CMD_TAKE;
          end
        end

        S_CMD_TAKE: begin
          if (take_done_reg) begin
            m_cmd_done_valid  <= 1'b1;
            m_cmd_done_status <= 2'd0;
            state_reg         <= S_QWR;
          end
        end

        // QUEUE STATE WRITE
        S_QWR: begin
          if (ignore_extra_reg) begin
            db_ignored <= 1'b1;
          end
          ignore_extra_reg <= 1'b0;
          qs_en <= 1'b1;
          qs_we <= 1'b1;
          qs_addr <= conn_reg;
          qs_wdata <= {
            q_sq_fail_host,
            q_sq_fail_index,
            q_sq_fail_mask,
            q_swept,
            q_read_credit,
            q_acked,
            q_park_queued,
            q_sq_parked,
            q_err_status,
            q_err_seq,
            q_err_named,
            q_queued || sq_need,
            q_sq_busy,
            q_retire,
            q_rq_prod,
            q_sq_done,
            q_sq_fetch,
            q_sq_prod,
            q_rq_base,
            q_sq_base,
            q_recv_cq,
            q_send_cq,
            q_rq_log,
            q_sq_log,
            q_gen,
            q_error,
            q_valid
          };
          fetch_push <= !q_queued && sq_need;
          fetch_push_conn <= conn_reg;
          state_reg <= S_IDLE;
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase

      // The command completes once every descriptor read that was in flight
      // at the end of its walk has returned, so no beat of the old
      // incarnation is left.
      if (destroy_wait_reg && state_reg == S_IDLE && (destroy_snap_reg & ck_busy_reg) == 0 &&
          !recv_destroy_busy) begin
        destroy_wait_reg  <= 1'b0;
        m_cmd_done_valid  <= 1'b1;
        m_cmd_done_status <= 2'd0;
      end
    end
  end

  // RETIRE STREAM COUNT
  always @(posedge clk) begin
    if (rst) begin
      rt_count_reg <= {RT_COUNT_W{1'b0}};
      rt_load_reg  <= 1'b0;
      rt_data_reg  <= 1'b0;
    end else begin
      rt_count_reg <= rt_count_reg + {{(RT_COUNT_W - 1) {1'b0}}, rt_issue} -
          {{(RT_COUNT_W - 1) {1'b0}}, rt_finish_answer} -
          {{(RT_COUNT_W - 1) {1'b0}}, rt_finish_data};
      rt_load_reg  <= (state_reg == S_RT_STREAM) && map_done && !rt_halt_reg && map_hit &&
          map_removed && (map_hit_ptr < SEND_SLOTS[PTR_W-1:0]);
      rt_data_reg <= rt_load_reg;
    end
    rt_data_slot_reg <= rt_load_slot_reg;
  end

  // DESTROY SNAPSHOT

  always @(posedge clk) begin
    if (rst) begin
      destroy_snap_reg <= {COOKIES{1'b0}};
    end else if (state_reg == S_WK_END && op_reg == SRC_CMD[SRC_W-1:0] &&
                 cmd_op_reg == CMD_DESTROY) begin
      destroy_snap_reg <= ck_busy_reg;
    end else begin
      destroy_snap_reg <= destroy_snap_reg & ck_busy_reg;
    end
  end

  // ==========================================================================
  // DONE-INDEX QUERY
  // ==========================================================================

  vtr_wq_query #(
      .CONN_W(CONN_W),
      .SEQ_W (SEQ_W)
  ) u_query (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done_reg),
      .s_query_valid  (s_query_valid),
      .s_query_ready  (s_query_ready),
      .s_query_conn   (s_query_conn),
      .m_query_valid  (m_query_valid),
      .m_query_ready  (m_query_ready),
      .m_query_sq_done(m_query_sq_done),
      .m_query_rq_done(m_query_rq_done),
      .engine_port    (qs_en),
      .ram_read       (query_read),
      .ram_conn       (query_conn),
      .ram_sq_done    (qs_rdata[Q_SQ_DONE+:SEQ_W]),
      .ram_rq_done    (recv_rq_done),
      .engine_load    ((state_reg == S_QGET) && !qs_en),
      .engine_idle    (state_reg == S_IDLE),
      .engine_conn    (conn_reg),
      .engine_sq_done (q_sq_done)
  );

  // ==========================================================================
  // RESPONDER READ WORK
  // ==========================================================================

  vtr_wq_rwork #(
      .READ_SLOTS(READ_SLOTS)
  ) u_rwork (
      .clk               (clk),
      .rst               (rst),
      .filled            (read_filled),
      .init_done         (init_done_reg),
      .s_rslot_valid     (s_rslot_valid),
      .s_rslot_ready     (s_rslot_ready),
      .s_rslot_expected  (s_rslot_expected),
      .s_rslot_msg_id    (s_rslot_msg_id),
      .s_rslot_key       (s_rslot_key),
      .s_rslot_vaddr     (s_rslot_vaddr),
      .s_rslot_len       (s_rslot_len),
      .s_rslot_sink_key  (s_rslot_sink_key),
      .s_rslot_sink_vaddr(s_rslot_sink_vaddr),
      .m_rslot_valid     (m_rslot_valid),
      .m_rslot_ready     (m_rslot_ready),
      .m_rslot_granted   (m_rslot_granted),
      .m_rslot_slot      (m_rslot_slot),
      .read_re           (read_re),
      .read_raddr        (read_raddr),
      .read_rdata        (read_rdata),
      .free_push         (read_free_push || take_free_valid),
      .free_slot         (read_free_push ? read_free_slot : take_free_slot),
      .free_ready        (read_free_ready),
      .free_valid        (read_free_valid),
      .free_pop          (read_free_pop),
      .free_count        (read_free_count)
  );

  // ==========================================================================
  // PARK QUEUE
  // ==========================================================================

  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_park_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (park_push),
      .s_ready    (park_ready),
      .s_data     (conn_reg),
      .m_valid    (park_valid),
      .m_ready    (park_pop),
      .m_data     (park_conn),
      .count      (),
      .almost_full()
  );

  // ==========================================================================
  // DOORBELL CAPTURE
  // ==========================================================================

  // Doorbells never wait for the engine. A destroy drops the doorbells that
  // wait for its connection, as they would have been taken before it. A
  // create drops them too, and they are counted as ignored because they
  // came while the connection was free.
  assign s_db_ready = init_done_reg && db_capture_ready;
  assign db_drop = (state_reg == S_CMD) &&
      ((cmd_op_reg == CMD_CREATE) || (cmd_op_reg == CMD_DESTROY));

  vtr_wq_doorbell #(
      .CONN_COUNT(CONN_COUNT)
  ) u_doorbell (
      .clk         (clk),
      .rst         (rst),
      .s_db_valid  (s_db_valid && init_done_reg),
      .s_db_ready  (db_capture_ready),
      .s_db_recv   (s_db_recv),
      .s_db_conn   (s_db_conn),
      .s_db_index  (s_db_index),
      .m_valid     (db_valid),
      .m_ready     (db_pop),
      .m_conn      (db_conn),
      .m_send      (db_send),
      .m_recv      (db_recv),
      .m_send_index(db_send_index),
      .m_recv_index(db_recv_index),
      .drop_valid  (db_drop),
      .drop_conn   (conn_reg),
      .drop_send   (db_drop_send),
      .drop_recv   (db_drop_recv)
  );

  // WALK HOLD
  // Admission lookups and consumes of a connection wait from the cycle the
  // engine takes a fault, a command or an error beat of it until the
  // operation ends, so one taken after them sees the walk they cause. The
  // receive walk comes late in the engine's walk, and a lookup taken in
  // between would otherwise hit a descriptor that the fault has already
  // flushed. Builder lookups of the connection miss over the same span.
  reg               walking_reg;
  wire              hold_accept;
  wire [CONN_W-1:0] hold_accept_conn;
  wire              hold_engine;

  always @(posedge clk) begin
    if (rst) begin
      walking_reg <= 1'b0;
    end else if (state_reg == S_WK_MSG) begin
      walking_reg <= 1'b1;
    end else if (state_reg == S_WK_END) begin
      walking_reg <= 1'b0;
    end
  end

  assign hold_accept = accept && (grant[SRC_TX_FAULT] || grant[SRC_ACK_FAULT] ||
      grant[SRC_RX_FAULT] || grant[SRC_TAKE_FAULT] || grant[SRC_CMD] ||
      (grant[SRC_RDATA] && s_desc_r_error));
  assign hold_accept_conn = grant[SRC_TAKE_FAULT] ? take_fault_conn :
      grant[SRC_TX_FAULT] ? s_tx_fault_conn :
      grant[SRC_ACK_FAULT] ? s_ack_fault_conn : grant[SRC_RX_FAULT] ? rx_fault_conn :
      grant[SRC_CMD] ? s_cmd_conn : ck_conn_reg[s_desc_r_cookie[COOKIE_W-1:0]];
  assign hold_engine = ((state_reg != S_IDLE) &&
      (op_reg == SRC_TX_FAULT[SRC_W-1:0] || op_reg == SRC_ACK_FAULT[SRC_W-1:0] ||
       op_reg == SRC_RX_FAULT[SRC_W-1:0] || op_reg == SRC_TAKE_FAULT[SRC_W-1:0] ||
       op_reg == SRC_CMD[SRC_W-1:0] ||
       (op_reg == SRC_RDATA[SRC_W-1:0] && beat_error_reg))) ||
      state_reg == S_ERROR || state_reg == S_WK_MSG || walking_reg;

  // ==========================================================================
  // MAP AND RECEIVE CACHE
  // ==========================================================================

  vtr_wq_map #(
      .CONN_W(CONN_W),
      .SETS  (MAP_SETS),
      .WAYS  (MAP_WAYS),
      .PTR_W (PTR_W)
  ) u_map (
      .clk           (clk),
      .rst           (rst),
      .clear_valid   (sweeping && (sweep_reg < MAP_SETS)),
      .clear_set     (sweep_reg[MAP_SET_W-1:0]),
      .s_op_valid    (map_port_valid),
      .s_op_ready    (map_port_ready),
      .s_op_code     (take_map_valid ? take_map_code : map_code),
      .s_op_kind     (KIND_MSG),
      .s_op_conn     (take_map_valid ? take_map_conn : conn_reg),
      .s_op_gen      (take_map_valid ? take_map_gen : q_gen),
      .s_op_key      (take_map_valid ? take_map_key : map_key),
      .s_op_ptr      (take_map_ptr),
      .s_op_flag     (take_map_flag),
      .compare_hold  (q_read_credit == {SEQ_W{1'b0}}),
      .compare_cancel(rt_stop_reg),
      .compare_read  (map_compare_read),
      .compare_held  (map_compare_held),
      .m_done        (map_answer),
      .m_hit         (map_hit),
      .m_full        (map_full),
      .m_flag        (),
      .m_removed     (map_removed),
      .m_ptr         (map_hit_ptr)
  );

  // The take pipeline's operation always goes in, and an engine operation
  // waits for a cycle the pipeline leaves free. Answers come two cycles
  // after the operation, so a two-stage record tells whose each one is.
  assign map_port_valid = take_map_valid || map_valid;
  assign map_ready = map_port_ready && !take_map_valid;
  assign map_done = map_answer && !map_owner_reg[1];

  always @(posedge clk) begin
    if (rst) begin
      map_owner_reg <= 2'b00;
    end else begin
      map_owner_reg <= {map_owner_reg[0], take_map_valid && map_port_ready};
    end
  end

  // ==========================================================================
  // TAKE PIPELINE
  // ==========================================================================

  vtr_wq_take #(
      .CONN_COUNT(CONN_COUNT),
      .SEND_SLOTS(SEND_SLOTS),
      .READ_SLOTS(READ_SLOTS)
  ) u_take (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (init_done_reg),
      .clear_valid         (sweeping),
      .clear_conn          (sweep_reg[CONN_W-1:0]),
      .s_look_valid        (s_sdesc_valid),
      .s_look_ready        (s_sdesc_ready),
      .s_look_conn         (s_sdesc_conn),
      .s_look_gen          (s_sdesc_gen),
      .s_look_seq          (s_sdesc_seq),
      .s_look_take         (s_sdesc_take),
      .s_look_first_psn    (s_sdesc_first_psn),
      .s_look_send_seq     (s_sdesc_send_seq),
      .s_look_read_seq     (s_sdesc_read_seq),
      .m_look_valid        (m_sdesc_valid),
      .m_look_ready        (m_sdesc_ready),
      .m_look_hit          (m_sdesc_hit),
      .m_look_read_response(m_sdesc_read_response),
      .m_look_opcode       (m_sdesc_opcode),
      .m_look_length       (m_sdesc_length),
      .m_look_laddr        (m_sdesc_laddr),
      .m_look_lkey         (m_sdesc_lkey),
      .m_look_raddr        (m_sdesc_raddr),
      .m_look_rkey         (m_sdesc_rkey),
      .m_look_msg_id       (m_sdesc_msg_id),
      .m_look_first_psn    (m_sdesc_first_psn),
      .s_act_valid         (s_rwork_activate_valid),
      .s_act_ready         (s_rwork_activate_ready),
      .s_act_conn          (s_rwork_activate_conn),
      .s_act_gen           (s_rwork_activate_gen),
      .s_act_slot          (s_rwork_activate_rslot[READ_W-1:0]),
      .m_free_valid        (take_free_valid),
      .m_free_ready        (!read_free_push),
      .m_free_slot         (take_free_slot),
      .s_eng_valid         (take_op_valid),
      .s_eng_ready         (take_op_ready),
      .s_eng_op            (take_op),
      .s_eng_conn          (conn_reg),
      .s_eng_gen           (gen_reg),
      .s_eng_slot          (take_slot),
      .s_eng_desc          (beat_reg),
      .m_eng_valid         (take_answer),
      .m_eng_empty         (take_empty),
      .m_eng_slot          (take_answer_slot),
      .m_eng_bind          (take_bind),
      .m_eng_named         (take_named),
      .m_eng_named_seq     (take_named_seq),
      .hold_accept         (hold_accept),
      .hold_accept_conn    (hold_accept_conn),
      .hold_engine         (hold_engine),
      .hold_engine_conn    (conn_reg),
      .wait_accept         (accept && grant[SRC_RETIRE]),
      .wait_accept_conn    (s_sdesc_retire_conn),
      .wait_engine         ((state_reg != S_IDLE) && (op_reg == SRC_RETIRE[SRC_W-1:0])),
      .map_wait            (map_valid),
      .m_map_valid         (take_map_valid),
      .m_map_code          (take_map_code),
      .m_map_conn          (take_map_conn),
      .m_map_gen           (take_map_gen),
      .m_map_key           (take_map_key),
      .m_map_ptr           (take_map_ptr),
      .m_map_flag          (take_map_flag),
      .s_map_hit           (map_hit),
      .s_map_full          (map_full),
      .s_map_ptr           (map_hit_ptr),
      .m_read_re           (read_re),
      .m_read_addr         (read_raddr),
      .s_read_data         (read_rdata),
      .m_wake_valid        (wake_push),
      .m_wake_conn         (wake_conn),
      .m_wake_cause        (wake_cause),
      .m_fault_valid       (take_fault_valid),
      .m_fault_ready       (take_fault_ready),
      .m_fault_conn        (take_fault_conn),
      .m_fault_gen         (take_fault_gen),
      .m_report_valid      (take_report_valid),
      .m_report_ready      (take_report_ready),
      .m_report_conn       (take_report_conn),
      .m_report_gen        (take_report_gen),
      .s_bind_read         (qs_en && !qs_we),
      .s_bind_conn         (qs_addr),
      .m_bind              (bind_copy)
  );

  // ERROR MERGE
  // Malformed descriptors are reported by the take pipeline and the other
  // errors by the engine, in turn. The choice holds while the output waits.
  reg  error_hold_reg;
  reg  error_pick_take_reg;
  wire error_pick_take;

  assign error_pick_take = error_hold_reg ? error_pick_take_reg :
      (take_report_valid && (!engine_error_valid || !error_pick_take_reg));
  assign m_error_valid = error_pick_take ? take_report_valid : engine_error_valid;
  assign {m_error_conn, m_error_gen, m_error_status} = error_pick_take ?
      {take_report_conn, take_report_gen, `VTR_ST_LENGTH} : engine_error_data;
  assign take_report_ready = error_pick_take && m_error_ready;
  assign engine_error_ready = !error_pick_take && m_error_ready;

  always @(posedge clk) begin
    if (rst) begin
      error_hold_reg      <= 1'b0;
      error_pick_take_reg <= 1'b0;
    end else begin
      error_hold_reg <= m_error_valid && !m_error_ready;
      if (m_error_valid) begin
        error_pick_take_reg <= error_pick_take;
      end
    end
  end

  // ==========================================================================
  // RECEIVE SIDE
  // ==========================================================================

  wire [CQE_W-1:0] recv_cqe_data;
  wire             recv_cqe_valid;
  wire             recv_cqe_ready;

  localparam RECV_COOKIE_W = $clog2(RECV_COOKIES);

  wire                     recv_freed;
  wire                     recv_freed_own;
  wire [       CONN_W-1:0] recv_freed_conn;
  wire                     recheck_valid;
  wire                     recheck_ready;
  wire [       CONN_W-1:0] recheck_conn;
  wire                     look_index_read;
  wire [       CONN_W-1:0] look_index_conn;
  wire [        SEQ_W-1:0] look_index;
  wire                     fill_valid;
  wire                     fill_ready;
  wire                     fill_flush;
  wire [       CONN_W-1:0] fill_conn;
  wire [   `VTR_GEN_W-1:0] fill_gen;
  wire [        SEQ_W-1:0] fill_seq;
  wire [    `VTR_CQ_W-1:0] fill_cq;
  wire [            191:0] fill_desc;
  wire [RECV_COOKIE_W-1:0] fill_tag;
  wire                     fill_result_valid;
  wire                     fill_result_full;
  wire [       CONN_W-1:0] fill_result_conn;
  wire [   `VTR_GEN_W-1:0] fill_result_gen;
  wire [        SEQ_W-1:0] fill_result_seq;
  wire [RECV_COOKIE_W-1:0] fill_result_tag;
  wire                     recv_ar_valid;
  wire                     recv_ar_ready;
  wire [             63:0] recv_ar_addr;
  wire [              8:0] recv_ar_bytes;
  wire [RECV_COOKIE_W-1:0] recv_ar_cookie;
  wire                     recv_r_valid;
  wire                     recv_r_ready;
  wire                     fetch_fault_valid;
  wire                     fetch_fault_ready;
  wire [       CONN_W-1:0] fetch_fault_conn;
  wire [   `VTR_GEN_W-1:0] fetch_fault_gen;

  vtr_wq_recv #(
      .CONN_COUNT(CONN_COUNT),
      .SETS      (RECV_SETS),
      .WAYS      (RECV_WAYS),
      .CLEAR_W   (SWEEP_W),
      .TAG_W     (RECV_COOKIE_W)
  ) u_recv (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (init_done_reg),
      .clear_valid         (sweeping),
      .clear_index         (sweep_reg),
      .s_look_valid        (s_rdesc_valid),
      .s_look_ready        (s_rdesc_ready),
      .s_look_conn         (s_rdesc_conn),
      .s_look_gen          (s_rdesc_gen),
      .s_look_seq          (s_rdesc_seq),
      .m_look_valid        (m_rdesc_valid),
      .m_look_ready        (m_rdesc_ready),
      .m_look_hit          (m_rdesc_hit),
      .m_look_addr         (m_rdesc_addr),
      .m_look_key          (m_rdesc_key),
      .m_look_length       (m_rdesc_length),
      .s_consume_valid     (s_rdesc_consume_valid),
      .s_consume_ready     (s_rdesc_consume_ready),
      .s_consume_conn      (s_rdesc_consume_conn),
      .s_consume_gen       (s_rdesc_consume_gen),
      .s_consume_seq       (s_rdesc_consume_seq),
      .s_consume_byte_count(s_rdesc_consume_byte_count),
      .hold_accept         (hold_accept),
      .hold_accept_conn    (hold_accept_conn),
      .hold_engine         (hold_engine),
      .hold_engine_conn    (conn_reg),
      .s_op_valid          (recv_valid),
      .s_op_ready          (recv_ready),
      .s_op_code           (recv_code),
      .s_op_conn           (conn_reg),
      .s_op_gen            (q_gen),
      .s_op_seq            (recv_seq),
      .s_op_cqe            (cqe_mode_reg),
      .m_op_done           (recv_done),
      .s_fill_valid        (fill_valid),
      .s_fill_ready        (fill_ready),
      .s_fill_flush        (fill_flush),
      .s_fill_conn         (fill_conn),
      .s_fill_gen          (fill_gen),
      .s_fill_seq          (fill_seq),
      .s_fill_cq           (fill_cq),
      .s_fill_desc         (fill_desc),
      .s_fill_tag          (fill_tag),
      .m_fill_valid        (fill_result_valid),
      .m_fill_full         (fill_result_full),
      .m_fill_conn         (fill_result_conn),
      .m_fill_gen          (fill_result_gen),
      .m_fill_seq          (fill_result_seq),
      .m_fill_tag          (fill_result_tag),
      .s_state_read        (qs_en || query_read),
      .s_state_conn        (qs_en ? qs_addr : query_conn),
      .m_state_rq_done     (recv_rq_done),
      .s_look_index_read   (look_index_read),
      .s_look_index_conn   (look_index_conn),
      .m_look_index        (look_index),
      .m_cqe_valid         (recv_cqe_valid),
      .m_cqe_ready         (recv_cqe_ready),
      .m_cqe_data          (recv_cqe_data),
      .m_freed             (recv_freed),
      .m_freed_own         (recv_freed_own),
      .m_freed_conn        (recv_freed_conn),
      .m_recheck_valid     (recheck_valid),
      .m_recheck_ready     (recheck_ready),
      .m_recheck_conn      (recheck_conn)
  );

  // RECEIVE FETCH
  vtr_wq_rfetch #(
      .CONN_COUNT(CONN_COUNT),
      .COOKIES   (RECV_COOKIES),
      .CLEAR_W   (SWEEP_W)
  ) u_rfetch (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done_reg),
      .cfg_recv_credit(cfg_recv_credit),
      .clear_valid    (sweeping),
      .clear_index    (sweep_reg),
      .s_ring_valid   (ring_valid),
      .s_ring_code    (ring_code),
      .s_ring_conn    (conn_reg),
      .s_ring_gen     (ring_gen),
      .s_ring_base    (cmd_rq_base_reg),
      .s_ring_log     (cmd_rq_log_reg),
      .s_ring_cq      (cmd_recv_cq_reg),
      .s_ring_index   (ring_index),
      .s_recheck_valid(recheck_valid),
      .s_recheck_ready(recheck_ready),
      .s_recheck_conn (recheck_conn),
      .freed          (recv_freed),
      .freed_own      (recv_freed_own),
      .freed_conn     (recv_freed_conn),
      .m_look_read    (look_index_read),
      .m_look_conn    (look_index_conn),
      .s_look_index   (look_index),
      .m_ar_valid     (recv_ar_valid),
      .m_ar_ready     (recv_ar_ready),
      .m_ar_addr      (recv_ar_addr),
      .m_ar_bytes     (recv_ar_bytes),
      .m_ar_cookie    (recv_ar_cookie),
      .s_r_valid      (recv_r_valid),
      .s_r_ready      (recv_r_ready),
      .s_r_cookie     (s_desc_r_cookie[RECV_COOKIE_W-1:0]),
      .s_r_data       (s_desc_r_data),
      .s_r_last       (s_desc_r_last),
      .s_r_error      (s_desc_r_error),
      .m_fill_valid   (fill_valid),
      .m_fill_ready   (fill_ready),
      .m_fill_flush   (fill_flush),
      .m_fill_conn    (fill_conn),
      .m_fill_gen     (fill_gen),
      .m_fill_seq     (fill_seq),
      .m_fill_cq      (fill_cq),
      .m_fill_desc    (fill_desc),
      .m_fill_tag     (fill_tag),
      .s_result_valid (fill_result_valid),
      .s_result_full  (fill_result_full),
      .s_result_conn  (fill_result_conn),
      .s_result_gen   (fill_result_gen),
      .s_result_seq   (fill_result_seq),
      .s_result_tag   (fill_result_tag),
      .m_fault_valid  (fetch_fault_valid),
      .m_fault_ready  (fetch_fault_ready),
      .m_fault_conn   (fetch_fault_conn),
      .m_fault_gen    (fetch_fault_gen),
      .m_destroy_busy (recv_destroy_busy)
  );

  // DESCRIPTOR READ PORT
  // Send and receive reads take turns on the port, and the choice holds
  // while the port waits. Cookies of receive reads have bit 7 set.
  reg  ar_hold_reg;
  reg  ar_pick_recv_reg;
  wire ar_pick_recv;

  assign ar_pick_recv = ar_hold_reg ? ar_pick_recv_reg :
      (recv_ar_valid && (!send_ar_valid || !ar_pick_recv_reg));
  assign m_desc_ar_valid = ar_pick_recv ? recv_ar_valid : send_ar_valid;
  assign m_desc_ar_addr = ar_pick_recv ? recv_ar_addr : send_ar_addr;
  assign m_desc_ar_bytes = ar_pick_recv ? recv_ar_bytes : send_ar_bytes;
  assign m_desc_ar_cookie = ar_pick_recv ?
      {1'b1, {(7 - RECV_COOKIE_W) {1'b0}}, recv_ar_cookie} : send_ar_cookie;
  assign recv_ar_ready = ar_pick_recv && m_desc_ar_ready;
  assign send_ar_ready = !ar_pick_recv && m_desc_ar_ready;

  always @(posedge clk) begin
    if (rst) begin
      ar_hold_reg      <= 1'b0;
      ar_pick_recv_reg <= 1'b0;
    end else begin
      ar_hold_reg <= m_desc_ar_valid && !m_desc_ar_ready;
      if (m_desc_ar_valid) begin
        ar_pick_recv_reg <= ar_pick_recv;
      end
    end
  end

  assign recv_r_valid = s_desc_r_valid && s_desc_r_cookie[7];
  assign s_desc_r_ready = s_desc_r_cookie[7] ? recv_r_ready : send_r_ready;

  // FAULT MERGE
  // A host read error of the receive fetch goes in ahead of the receive
  // path's faults, and the engine reports it on m_error. Its beat is taken
  // in the same cycle.
  assign rx_fault_fetch = fetch_fault_valid;
  assign rx_fault_valid = fetch_fault_valid || s_rx_fault_valid;
  assign rx_fault_conn = fetch_fault_valid ? fetch_fault_conn : s_rx_fault_conn;
  assign rx_fault_gen = fetch_fault_valid ? fetch_fault_gen : s_rx_fault_gen;
  assign rx_fault_status = fetch_fault_valid ? `VTR_ST_HOST_ERROR : s_rx_fault_status;
  assign fetch_fault_ready = fetch_fault_valid && rx_fault_ready;
  assign s_rx_fault_ready = !fetch_fault_valid && rx_fault_ready;

  // COMPLETION MERGE
  // Send and receive completions go to different rings, so they take turns.
  // The choice holds while the output waits, so the fields stay stable.
  reg  cqe_hold_reg;
  reg  cqe_pick_recv_reg;
  wire cqe_pick_recv;

  assign cqe_pick_recv = cqe_hold_reg ? cqe_pick_recv_reg :
      (recv_cqe_valid && (!engine_cqe_valid || !cqe_pick_recv_reg));
  assign m_cqe_valid = cqe_pick_recv ? recv_cqe_valid : engine_cqe_valid;
  assign {m_cqe_conn, m_cqe_gen, m_cqe_cq, m_cqe_recv, m_cqe_opcode, m_cqe_status, m_cqe_wr_id,
          m_cqe_byte_count, m_cqe_ring_index} = cqe_pick_recv ? recv_cqe_data : engine_cqe_data;
  assign recv_cqe_ready = cqe_pick_recv && m_cqe_ready;
  assign engine_cqe_ready = !cqe_pick_recv && m_cqe_ready;

  always @(posedge clk) begin
    if (rst) begin
      cqe_hold_reg      <= 1'b0;
      cqe_pick_recv_reg <= 1'b0;
    end else begin
      cqe_hold_reg <= m_cqe_valid && !m_cqe_ready;
      if (m_cqe_valid) begin
        cqe_pick_recv_reg <= cqe_pick_recv;
      end
    end
  end

endmodule
