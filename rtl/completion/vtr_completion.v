// Completion queues, interrupt moderation and asynchronous events.
`include "vtr_defs.vh"

module vtr_completion #(
    parameter CQ_COUNT     = `VTR_CQ_COUNT,
    parameter VECTOR_COUNT = `VTR_VECTOR_COUNT,
    parameter TICK_CYCLES  = `VTR_TICK_CYCLES,
    parameter CONN_W       = `VTR_CONN_IDX_W,
    parameter CQ_W         = $clog2(CQ_COUNT),                    // derived
    parameter VECTOR_W     = $clog2(VECTOR_COUNT),                // derived
    parameter INDEX_W      = (CQ_W > VECTOR_W) ? CQ_W : VECTOR_W  // derived
) (
    input  wire clk,
    input  wire rst,
    output wire init_done,

    // COMMANDS
    input  wire               s_cmd_valid,
    output wire               s_cmd_ready,
    input  wire [        1:0] s_cmd_op,
    input  wire [INDEX_W-1:0] s_cmd_index,       // CQ number or vector
    input  wire [      127:0] s_cmd_data,        // argument words 0 to 3
    output wire               m_cmd_done_valid,
    output wire [        7:0] m_cmd_done_status,

    // CQ DOORBELLS
    input  wire            s_cqdb_valid,
    output wire            s_cqdb_ready,
    input  wire [CQ_W-1:0] s_cqdb_cq,
    input  wire [    15:0] s_cqdb_consumer,
    input  wire            s_cqdb_arm,

    // SEND COMPLETIONS
    input  wire                  s_scqe_valid,
    output wire                  s_scqe_ready,
    input  wire [    CONN_W-1:0] s_scqe_conn,
    input  wire [`VTR_GEN_W-1:0] s_scqe_gen,
    input  wire [      CQ_W-1:0] s_scqe_cq,
    input  wire [          63:0] s_scqe_wr_id,
    input  wire [          31:0] s_scqe_byte_count,
    input  wire [          15:0] s_scqe_index,
    input  wire [`VTR_OPC_W-1:0] s_scqe_opcode,
    input  wire [ `VTR_ST_W-1:0] s_scqe_status,

    // RECEIVE COMPLETIONS
    input  wire                  s_rcqe_valid,
    output wire                  s_rcqe_ready,
    input  wire [    CONN_W-1:0] s_rcqe_conn,
    input  wire [`VTR_GEN_W-1:0] s_rcqe_gen,
    input  wire [      CQ_W-1:0] s_rcqe_cq,
    input  wire [          63:0] s_rcqe_wr_id,
    input  wire [          31:0] s_rcqe_byte_count,
    input  wire [          15:0] s_rcqe_index,
    input  wire [ `VTR_ST_W-1:0] s_rcqe_status,

    // CQ ERROR EVENTS
    output wire            m_cq_event_valid,
    input  wire            m_cq_event_ready,
    output wire [CQ_W-1:0] m_cq_event_cq,
    output wire [     7:0] m_cq_event_cause,

    // EVENT INTERRUPT REQUESTS
    input  wire                s_event_irq_valid,
    output wire                s_event_irq_ready,
    input  wire [VECTOR_W-1:0] s_event_irq_vector,

    // STATISTICS
    output wire stat_cq_overflow,
    output wire stat_doorbell_error,
    output wire stat_msix_error,

    // CQE WRITES
    output wire         m_cqe_aw_valid,
    input  wire         m_cqe_aw_ready,
    output wire [ 63:0] m_cqe_aw_addr,
    output wire [  7:0] m_cqe_aw_len,
    output wire         m_cqe_w_valid,
    input  wire         m_cqe_w_ready,
    output wire [511:0] m_cqe_w_data,
    output wire [ 63:0] m_cqe_w_strb,
    output wire         m_cqe_w_last,
    input  wire         s_cqe_b_valid,
    output wire         s_cqe_b_ready,
    input  wire         s_cqe_b_error,

    // INTERRUPT MESSAGE WRITES
    output wire         m_msix_aw_valid,
    input  wire         m_msix_aw_ready,
    output wire [ 63:0] m_msix_aw_addr,
    output wire [  7:0] m_msix_aw_len,
    output wire         m_msix_w_valid,
    input  wire         m_msix_w_ready,
    output wire [511:0] m_msix_w_data,
    output wire [ 63:0] m_msix_w_strb,
    output wire         m_msix_w_last,
    input  wire         s_msix_b_valid,
    output wire         s_msix_b_ready,
    input  wire         s_msix_b_error
);

  // COMMANDS AND OPERATIONS
  localparam [1:0] CMD_CQ_CREATE = 2'd0;
  localparam [1:0] CMD_CQ_DESTROY = 2'd1;
  localparam [1:0] CMD_CQ_QUERY = 2'd2;
  localparam [1:0] CMD_VECTOR_SET = 2'd3;
  localparam [7:0] STATUS_OK = 8'd0;
  localparam [7:0] STATUS_IN_USE = 8'd2;
  localparam [7:0] STATUS_NOT_FOUND = 8'd3;

  localparam SOURCES = 7;
  localparam SRC_CMD = 0;
  localparam SRC_HOST_ERROR = 1;
  localparam SRC_TIMER = 2;
  localparam SRC_DOORBELL = 3;
  localparam SRC_EVENT_IRQ = 4;
  localparam SRC_SEND = 5;
  localparam SRC_RECV = 6;

  localparam [7:0] CAUSE_OVERFLOW = 8'd0;
  localparam EVENT_W = CQ_W + 8;
  localparam EVENT_DEPTH = 4;

  localparam [CQ_W-1:0] LAST_CQ = CQ_COUNT[CQ_W-1:0] - 1'b1;
  localparam TICK_W = 17;
  localparam TICK_COUNT_W = $clog2(TICK_CYCLES);
  localparam [TICK_COUNT_W-1:0] TICK_LAST = TICK_CYCLES - 1;
  localparam HINT_W = 1 + TICK_W;

  // CQ RECORD
  localparam REC_VALID = 0;
  localparam REC_ERROR = 1;
  localparam REC_ARMED = 2;
  localparam REC_LOG_LO = 3;  // log2 entries, 4 bits
  localparam REC_VECTOR_LO = 7;  // 6 bits
  localparam REC_BASE_LO = 13;  // base bits 63:6, 58 bits
  localparam REC_PRODUCER_LO = 71;
  localparam REC_CONSUMER_LO = 87;
  localparam REC_COUNT_LO = 103;  // moderation count
  localparam REC_TIME_LO = 119;  // moderation time in ticks
  localparam REC_PENDING_LO = 135;  // CQEs since the arm
  localparam REC_FIRST_LO = 151;  // tick of the first of them, 17 bits
  localparam REC_W = 168;

  // CQE request, as carried from a source to the last stage
  localparam CQE_REQ_W = CONN_W + 64 + 32 + 16 + 8 + 8;

  // INITIALIZATION SWEEP
  // Clears every CQ record and moderation timer before work is taken.
  reg            init_done_reg;
  reg [CQ_W-1:0] init_index_reg;

  assign init_done = init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_done_reg  <= 1'b0;
      init_index_reg <= {CQ_W{1'b0}};
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_CQ) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // TICKS
  reg [TICK_COUNT_W-1:0] tick_divider_reg;
  reg [      TICK_W-1:0] now_tick_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_divider_reg <= {TICK_COUNT_W{1'b0}};
      now_tick_reg     <= {TICK_W{1'b0}};
    end else if (tick_divider_reg == TICK_LAST) begin
      tick_divider_reg <= {TICK_COUNT_W{1'b0}};
      now_tick_reg     <= now_tick_reg + 1'b1;
    end else begin
      tick_divider_reg <= tick_divider_reg + 1'b1;
    end
  end

  // MODERATION TIMER SWEEP
  // One timer entry is read a cycle. An entry past its deadline offers its CQ
  // as a hint, and the pipeline checks the CQ record before it acts.
  reg  [  CQ_W-1:0] sweep_index_reg;
  reg  [  CQ_W-1:0] sweep_read_index_reg;
  reg               sweep_read_valid_reg;
  wire [HINT_W-1:0] hint_rdata;
  wire [TICK_W-1:0] hint_late;
  wire              hint_due;
  wire              hint_push_ready;
  wire              hint_valid;
  wire [  CQ_W-1:0] hint_cq;
  wire              hint_pop;
  wire              timer_we;
  wire [  CQ_W-1:0] timer_waddr;
  wire [HINT_W-1:0] timer_wdata;

  always @(posedge clk) begin
    if (rst) begin
      sweep_index_reg      <= {CQ_W{1'b0}};
      sweep_read_index_reg <= {CQ_W{1'b0}};
      sweep_read_valid_reg <= 1'b0;
    end else begin
      sweep_read_valid_reg <= init_done_reg;
      sweep_read_index_reg <= sweep_index_reg;
      if (init_done_reg) begin
        sweep_index_reg <= sweep_index_reg + 1'b1;
      end
    end
  end

  vtr_ram_1r1w #(
      .DEPTH(CQ_COUNT),
      .WIDTH(HINT_W)
  ) timer_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (timer_we),
      .waddr(timer_waddr),
      .wdata(timer_wdata),
      .re   (init_done_reg),
      .raddr(sweep_index_reg),
      .rdata(hint_rdata)
  );

  assign hint_late = now_tick_reg - hint_rdata[TICK_W-1:0];
  assign hint_due  = sweep_read_valid_reg && hint_rdata[TICK_W] && !hint_late[TICK_W-1];

  vtr_fifo #(
      .WIDTH  (CQ_W),
      .DEPTH  (8),
      .STORAGE("FLOP")
  ) hint_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (hint_due && hint_push_ready),
      .s_ready    (hint_push_ready),
      .s_data     (sweep_read_index_reg),
      .m_valid    (hint_valid),
      .m_ready    (hint_pop),
      .m_data     (hint_cq),
      .count      (),
      .almost_full()
  );

  // HOST ERRORS ON CQE WRITES
  wire            host_error_push;
  wire            host_error_push_ready;
  wire [CQ_W-1:0] host_error_push_cq;
  wire            host_error_valid;
  wire [CQ_W-1:0] host_error_cq;
  wire            host_error_pop;

  vtr_fifo #(
      .WIDTH  (CQ_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) host_error_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (host_error_push),
      .s_ready    (host_error_push_ready),
      .s_data     (host_error_push_cq),
      .m_valid    (host_error_valid),
      .m_ready    (host_error_pop),
      .m_data     (host_error_cq),
      .count      (),
      .almost_full()
  );

  // SOURCE ARBITRATION
  // An operation is issued every other cycle at most, so each read of a CQ
  // record needs forwarding only from the write of the one before it.
  wire [SOURCES-1:0] request;
  wire [SOURCES-1:0] grant;
  wire [        2:0] grant_index;
  wire               grant_valid;
  wire               issue;
  wire               room;
  reg                s1_valid_reg;
  wire               cqe_out_almost_full;
  wire               msix_almost_full;
  wire               event_almost_full;

  assign room = init_done_reg && !s1_valid_reg && !cqe_out_almost_full && !msix_almost_full &&
      !event_almost_full;

  assign request[SRC_CMD] = s_cmd_valid;
  assign request[SRC_HOST_ERROR] = host_error_valid;
  assign request[SRC_TIMER] = hint_valid;
  assign request[SRC_DOORBELL] = s_cqdb_valid;
  assign request[SRC_EVENT_IRQ] = s_event_irq_valid;
  assign request[SRC_SEND] = s_scqe_valid;
  assign request[SRC_RECV] = s_rcqe_valid;

  vtr_rr_arb #(
      .N(SOURCES)
  ) source_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (request & {SOURCES{room}}),
      .accept     (issue),
      .lock       (1'b0),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign issue             = grant_valid;

  assign s_cmd_ready       = issue && grant[SRC_CMD];
  assign host_error_pop    = issue && grant[SRC_HOST_ERROR];
  assign hint_pop          = issue && grant[SRC_TIMER];
  assign s_cqdb_ready      = issue && grant[SRC_DOORBELL];
  assign s_event_irq_ready = issue && grant[SRC_EVENT_IRQ];
  assign s_scqe_ready      = issue && grant[SRC_SEND];
  assign s_rcqe_ready      = issue && grant[SRC_RECV];

  // Operation fields of the granted source
  reg [     CQ_W-1:0] issue_cq;
  reg [CQE_REQ_W-1:0] issue_cqe;

  always @* begin
    issue_cq = s_scqe_cq;
    issue_cqe = {
      s_scqe_conn, s_scqe_wr_id, s_scqe_byte_count, s_scqe_index, s_scqe_opcode, s_scqe_status
    };
    case (grant_index)
      SRC_CMD: issue_cq = s_cmd_index[CQ_W-1:0];
      SRC_HOST_ERROR: issue_cq = host_error_cq;
      SRC_TIMER: issue_cq = hint_cq;
      SRC_DOORBELL: issue_cq = s_cqdb_cq;
      SRC_EVENT_IRQ: issue_cq = {CQ_W{1'b0}};
      SRC_RECV: begin
        issue_cq = s_rcqe_cq;
        issue_cqe = {
          s_rcqe_conn,
          s_rcqe_wr_id,
          s_rcqe_byte_count,
          s_rcqe_index,
          `VTR_CQE_OP_RECV,
          s_rcqe_status
        };
      end
      default: ;
    endcase
  end

  // STAGE 1: RECORD READ
  reg  [          2:0] s1_source_reg;
  reg  [     CQ_W-1:0] s1_cq_reg;
  reg  [CQE_REQ_W-1:0] s1_cqe_reg;
  reg  [          1:0] s1_cmd_op_reg;
  reg  [  INDEX_W-1:0] s1_cmd_index_reg;
  reg  [        127:0] s1_cmd_data_reg;
  reg  [         15:0] s1_consumer_reg;
  reg                  s1_arm_reg;
  reg  [ VECTOR_W-1:0] s1_event_vector_reg;
  wire [    REC_W-1:0] rec_rdata;
  wire                 rec_we;
  wire [     CQ_W-1:0] rec_waddr;
  wire [    REC_W-1:0] rec_wdata;
  reg                  last_we_reg;
  reg  [     CQ_W-1:0] last_waddr_reg;
  reg  [    REC_W-1:0] last_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
    if (issue) begin
      s1_source_reg       <= grant_index;
      s1_cq_reg           <= issue_cq;
      s1_cqe_reg          <= issue_cqe;
      s1_cmd_op_reg       <= s_cmd_op;
      s1_cmd_index_reg    <= s_cmd_index;
      s1_cmd_data_reg     <= s_cmd_data;
      s1_consumer_reg     <= s_cqdb_consumer;
      s1_arm_reg          <= s_cqdb_arm;
      s1_event_vector_reg <= s_event_irq_vector;
    end
  end

  vtr_ram_1r1w #(
      .DEPTH(CQ_COUNT),
      .WIDTH(REC_W)
  ) cq_ram (
      .clk  (clk),
      .rst  (rst),
      .we   (rec_we),
      .waddr(rec_waddr),
      .wdata(rec_wdata),
      .re   (issue),
      .raddr(issue_cq),
      .rdata(rec_rdata)
  );

  // The record written in the issue cycle is not in the RAM's read data, so
  // it is taken from the last write instead.
  always @(posedge clk) begin
    if (rst) begin
      last_we_reg <= 1'b0;
    end else begin
      last_we_reg <= rec_we;
    end
    last_waddr_reg <= rec_waddr;
    last_wdata_reg <= rec_wdata;
  end

  // STAGE 2: UPDATE
  reg                 s2_valid_reg;
  reg [          2:0] s2_source_reg;
  reg [     CQ_W-1:0] s2_cq_reg;
  reg [CQE_REQ_W-1:0] s2_cqe_reg;
  reg [          1:0] s2_cmd_op_reg;
  reg [  INDEX_W-1:0] s2_cmd_index_reg;
  reg [        127:0] s2_cmd_data_reg;
  reg [         15:0] s2_consumer_reg;
  reg                 s2_arm_reg;
  reg [ VECTOR_W-1:0] s2_event_vector_reg;
  reg [    REC_W-1:0] s2_rec_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_source_reg <= s1_source_reg;
    s2_cq_reg <= s1_cq_reg;
    s2_cqe_reg <= s1_cqe_reg;
    s2_cmd_op_reg <= s1_cmd_op_reg;
    s2_cmd_index_reg <= s1_cmd_index_reg;
    s2_cmd_data_reg <= s1_cmd_data_reg;
    s2_consumer_reg <= s1_consumer_reg;
    s2_arm_reg <= s1_arm_reg;
    s2_event_vector_reg <= s1_event_vector_reg;
    s2_rec_reg <= (last_we_reg && (last_waddr_reg == s1_cq_reg)) ? last_wdata_reg : rec_rdata;
  end

  // Record fields
  wire              rec_valid = s2_rec_reg[REC_VALID];
  wire              rec_error = s2_rec_reg[REC_ERROR];
  wire              rec_armed = s2_rec_reg[REC_ARMED];
  wire [       3:0] rec_log = s2_rec_reg[REC_LOG_LO+:4];
  wire [       5:0] rec_vector = s2_rec_reg[REC_VECTOR_LO+:6];
  wire [      57:0] rec_base = s2_rec_reg[REC_BASE_LO+:58];
  wire [      15:0] rec_producer = s2_rec_reg[REC_PRODUCER_LO+:16];
  wire [      15:0] rec_consumer = s2_rec_reg[REC_CONSUMER_LO+:16];
  wire [      15:0] rec_count = s2_rec_reg[REC_COUNT_LO+:16];
  wire [      15:0] rec_time = s2_rec_reg[REC_TIME_LO+:16];
  wire [      15:0] rec_pending = s2_rec_reg[REC_PENDING_LO+:16];
  wire [TICK_W-1:0] rec_first = s2_rec_reg[REC_FIRST_LO+:TICK_W];

  wire [      15:0] ring_entries = 16'd1 << rec_log;
  wire [      15:0] used = rec_producer - rec_consumer;
  wire [      15:0] pending_plus = rec_pending + 1'b1;
  wire [TICK_W-1:0] elapsed = now_tick_reg - rec_first;
  wire [      15:0] consumer_step = s2_consumer_reg - rec_consumer;
  wire              consumer_ok = (consumer_step <= used);
  wire              time_up = (rec_time != 16'd0) && (elapsed >= {1'b0, rec_time});

  // Command arguments
  wire [      31:0] arg0 = s2_cmd_data_reg[31:0];
  wire [      63:0] arg_address = s2_cmd_data_reg[95:32];
  wire [      31:0] arg3 = s2_cmd_data_reg[127:96];

  reg               write_rec;
  reg  [ REC_W-1:0] rec_next;
  reg               timer_set;
  reg               timer_clear;
  reg               fire;
  reg               cqe_push;
  reg               event_push;
  reg  [       7:0] event_cause;
  reg               event_message;
  reg               cmd_done;
  reg  [       7:0] cmd_status;
  reg               vector_write;
  reg               overflow_count;
  reg               doorbell_error;

  always @* begin
    write_rec      = 1'b0;
    rec_next       = s2_rec_reg;
    timer_set      = 1'b0;
    timer_clear    = 1'b0;
    fire           = 1'b0;
    cqe_push       = 1'b0;
    event_push     = 1'b0;
    event_cause    = CAUSE_OVERFLOW;
    event_message  = 1'b0;
    cmd_done       = 1'b0;
    cmd_status     = STATUS_OK;
    vector_write   = 1'b0;
    overflow_count = 1'b0;
    doorbell_error = 1'b0;

    if (s2_valid_reg) begin
      case (s2_source_reg)
        SRC_CMD: begin
          cmd_done = 1'b1;
          case (s2_cmd_op_reg)
            CMD_CQ_CREATE: begin
              if (rec_valid) begin
                cmd_status = STATUS_IN_USE;
              end else begin
                write_rec = 1'b1;
                timer_clear = 1'b1;
                rec_next = {REC_W{1'b0}};
                rec_next[REC_VALID] = 1'b1;
                rec_next[REC_LOG_LO+:4] = arg0[19:16];
                rec_next[REC_VECTOR_LO+:6] = arg0[29:24];
                rec_next[REC_BASE_LO+:58] = arg_address[63:6];
                rec_next[REC_COUNT_LO+:16] = arg3[15:0];
                rec_next[REC_TIME_LO+:16] = arg3[31:16];
              end
            end
            CMD_CQ_DESTROY: begin
              if (!rec_valid) begin
                cmd_status = STATUS_NOT_FOUND;
              end else begin
                write_rec = 1'b1;
                timer_clear = 1'b1;
                rec_next[REC_VALID] = 1'b0;
              end
            end
            CMD_CQ_QUERY: begin
              cmd_status = rec_valid ? STATUS_OK : STATUS_NOT_FOUND;
            end
            CMD_VECTOR_SET: begin
              vector_write = 1'b1;
            end
            default: ;
          endcase
        end

        SRC_DOORBELL: begin
          if (!rec_valid || !consumer_ok) begin
            doorbell_error = 1'b1;
          end else begin
            write_rec = 1'b1;
            rec_next[REC_CONSUMER_LO+:16] = s2_consumer_reg;
            if (s2_arm_reg) begin
              rec_next[REC_PENDING_LO+:16] = 16'd0;
              if (rec_producer != s2_consumer_reg) begin
                fire = 1'b1;
                timer_clear = 1'b1;
                rec_next[REC_ARMED] = 1'b0;
              end else begin
                rec_next[REC_ARMED] = 1'b1;
              end
            end
          end
        end

        SRC_TIMER: begin
          if (rec_valid && rec_armed && (rec_pending != 16'd0) && time_up) begin
            write_rec = 1'b1;
            fire = 1'b1;
            timer_clear = 1'b1;
            rec_next[REC_ARMED] = 1'b0;
            rec_next[REC_PENDING_LO+:16] = 16'd0;
          end else if (!rec_valid || !rec_armed || (rec_pending == 16'd0)) begin
            timer_clear = 1'b1;
          end
        end

        SRC_HOST_ERROR: begin
          if (rec_valid && !rec_error) begin
            write_rec = 1'b1;
            rec_next[REC_ERROR] = 1'b1;
            event_push = 1'b1;
            event_cause = `VTR_ST_HOST_ERROR;
          end
        end

        SRC_EVENT_IRQ: begin
          event_message = 1'b1;
        end

        default: begin
          if (!rec_valid || rec_error) begin
            overflow_count = 1'b1;
          end else if (used == ring_entries) begin
            overflow_count = 1'b1;
            write_rec = 1'b1;
            rec_next[REC_ERROR] = 1'b1;
            event_push = 1'b1;
          end else begin
            cqe_push = 1'b1;
            write_rec = 1'b1;
            rec_next[REC_PRODUCER_LO+:16] = rec_producer + 1'b1;
            if (rec_armed) begin
              rec_next[REC_PENDING_LO+:16] = pending_plus;
              if (pending_plus >= rec_count) begin
                fire = 1'b1;
                timer_clear = 1'b1;
                rec_next[REC_ARMED] = 1'b0;
                rec_next[REC_PENDING_LO+:16] = 16'd0;
              end else if ((rec_pending == 16'd0) && (rec_time != 16'd0)) begin
                timer_set = 1'b1;
                rec_next[REC_FIRST_LO+:TICK_W] = now_tick_reg;
              end
            end
          end
        end
      endcase
    end
  end

  assign rec_we    = !init_done_reg || write_rec;
  assign rec_waddr = init_done_reg ? s2_cq_reg : init_index_reg;
  assign rec_wdata = init_done_reg ? rec_next : {REC_W{1'b0}};

  assign timer_we = !init_done_reg || timer_set || timer_clear;
  assign timer_waddr = init_done_reg ? s2_cq_reg : init_index_reg;
  assign timer_wdata = timer_set ? {1'b1, now_tick_reg + {1'b0, rec_time}} : {HINT_W{1'b0}};

  assign m_cmd_done_valid = cmd_done;
  assign m_cmd_done_status = cmd_status;
  assign stat_cq_overflow = overflow_count;
  assign stat_doorbell_error = doorbell_error;

  // CQE CONTENTS
  // The phase is the inverse of the ring pass, so the first pass writes ones
  // over a ring that software zeroed.
  wire [    CONN_W-1:0] cqe_conn = s2_cqe_reg[CQE_REQ_W-1-:CONN_W];
  wire [          63:0] cqe_wr_id = s2_cqe_reg[64+:64];
  wire [          31:0] cqe_byte_count = s2_cqe_reg[32+:32];
  wire [          15:0] cqe_index = s2_cqe_reg[16+:16];
  wire [           7:0] cqe_opcode = s2_cqe_reg[15:8];
  wire [           7:0] cqe_status = s2_cqe_reg[7:0];
  wire                  cqe_phase = !rec_producer[rec_log];
  wire [          14:0] cqe_slot = rec_producer[14:0] & (ring_entries[14:0] - 1'b1);
  reg  [`VTR_CQE_W-1:0] cqe_data;

  always @* begin
    cqe_data = {`VTR_CQE_W{1'b0}};
    cqe_data[`VTR_CQE_WR_ID] = cqe_wr_id;
    cqe_data[`VTR_CQE_BYTE_COUNT] = cqe_byte_count;
    cqe_data[`VTR_CQE_CONN] = {{(32 - CONN_W) {1'b0}}, cqe_conn};
    cqe_data[`VTR_CQE_MSG_ID] = {16'd0, cqe_index};
    cqe_data[`VTR_CQE_OPCODE] = cqe_opcode;
    cqe_data[`VTR_CQE_STATUS] = cqe_status;
    cqe_data[`VTR_CQE_PHASE_BIT] = cqe_phase;
  end

  // CQ ERROR EVENTS
  // The register block queues the event. The few entries here only cover its
  // ready, and the issue stops while they are nearly full, so no event is lost.
  wire               event_ready;
  wire [EVENT_W-1:0] event_out;

  vtr_fifo #(
      .WIDTH  (EVENT_W),
      .DEPTH  (EVENT_DEPTH),
      .STORAGE("FLOP")
  ) event_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (event_push),
      .s_ready    (event_ready),
      .s_data     ({s2_cq_reg, event_cause}),
      .m_valid    (m_cq_event_valid),
      .m_ready    (m_cq_event_ready),
      .m_data     (event_out),
      .count      (),
      .almost_full(event_almost_full)
  );

  assign m_cq_event_cq    = event_out[EVENT_W-1-:CQ_W];
  assign m_cq_event_cause = event_out[7:0];

  // MESSAGE REQUESTS
  // A message waits for the B responses of every CQE issued before it.
  reg  [15:0] cqe_issued_reg;
  wire [15:0] cqe_issued_next = cqe_issued_reg + {15'd0, cqe_push};
  wire        msix_push = fire || event_message;
  wire [ 5:0] msix_push_vector = fire ? rec_vector : s2_event_vector_reg;

  always @(posedge clk) begin
    if (rst) begin
      cqe_issued_reg <= 16'd0;
    end else begin
      cqe_issued_reg <= cqe_issued_next;
    end
  end

  vtr_cpl_writer #(
      .CQ_W        (CQ_W),
      .VECTOR_COUNT(VECTOR_COUNT)
  ) writer (
      .clk             (clk),
      .rst             (rst),
      .s_cqe_valid     (cqe_push),
      .s_cqe_cq        (s2_cq_reg),
      .s_cqe_base      (rec_base),
      .s_cqe_slot      (cqe_slot),
      .s_cqe_data      (cqe_data),
      .cqe_almost_full (cqe_out_almost_full),
      .s_msix_valid    (msix_push),
      .s_msix_vector   (msix_push_vector[VECTOR_W-1:0]),
      .s_msix_after    (cqe_issued_next),
      .msix_almost_full(msix_almost_full),
      .vector_write    (vector_write),
      .vector_index    (s2_cmd_index_reg[VECTOR_W-1:0]),
      .vector_mask     (arg0[8]),
      .vector_address  (arg_address),
      .vector_data     (arg3),
      .host_error_valid(host_error_push),
      .host_error_ready(host_error_push_ready),
      .host_error_cq   (host_error_push_cq),
      .stat_msix_error (stat_msix_error),
      .m_cqe_aw_valid  (m_cqe_aw_valid),
      .m_cqe_aw_ready  (m_cqe_aw_ready),
      .m_cqe_aw_addr   (m_cqe_aw_addr),
      .m_cqe_aw_len    (m_cqe_aw_len),
      .m_cqe_w_valid   (m_cqe_w_valid),
      .m_cqe_w_ready   (m_cqe_w_ready),
      .m_cqe_w_data    (m_cqe_w_data),
      .m_cqe_w_strb    (m_cqe_w_strb),
      .m_cqe_w_last    (m_cqe_w_last),
      .s_cqe_b_valid   (s_cqe_b_valid),
      .s_cqe_b_ready   (s_cqe_b_ready),
      .s_cqe_b_error   (s_cqe_b_error),
      .m_msix_aw_valid (m_msix_aw_valid),
      .m_msix_aw_ready (m_msix_aw_ready),
      .m_msix_aw_addr  (m_msix_aw_addr),
      .m_msix_aw_len   (m_msix_aw_len),
      .m_msix_w_valid  (m_msix_w_valid),
      .m_msix_w_ready  (m_msix_w_ready),
      .m_msix_w_data   (m_msix_w_data),
      .m_msix_w_strb   (m_msix_w_strb),
      .m_msix_w_last   (m_msix_w_last),
      .s_msix_b_valid  (s_msix_b_valid),
      .s_msix_b_ready  (s_msix_b_ready),
      .s_msix_b_error  (s_msix_b_error)
  );

endmodule
