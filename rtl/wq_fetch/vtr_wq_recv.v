// Receive side of the work-queue fetch: the descriptor cache, insert, consume, flush walk and receive done index.
`include "vtr_defs.vh"

module vtr_wq_recv #(
    parameter CONN_COUNT = 4096,
    parameter SETS = 256,
    parameter WAYS = 4,
    parameter CLEAR_W = 13,
    parameter TAG_W = 4,  // carried with an insert to its result
    parameter CONN_W = $clog2(CONN_COUNT),  // derived
    parameter CQE_W = CONN_W + `VTR_GEN_W + `VTR_CQ_W + 1 + 8 + `VTR_ST_W + 64 + 32 + 16  // derived
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // Initialization sweep
    input wire               clear_valid,
    input wire [CLEAR_W-1:0] clear_index,

    // Lookup from admission
    input  wire                      s_look_valid,
    output wire                      s_look_ready,
    input  wire [        CONN_W-1:0] s_look_conn,
    input  wire [    `VTR_GEN_W-1:0] s_look_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_look_seq,
    output wire                      m_look_valid,
    input  wire                      m_look_ready,
    output wire                      m_look_hit,
    output wire [              63:0] m_look_addr,
    output wire [              31:0] m_look_key,
    output wire [    `VTR_LEN_W-1:0] m_look_length,

    // Consume from the ACK engine
    input  wire                      s_consume_valid,
    output wire                      s_consume_ready,
    input  wire [        CONN_W-1:0] s_consume_conn,
    input  wire [    `VTR_GEN_W-1:0] s_consume_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_consume_seq,
    input  wire [    `VTR_LEN_W-1:0] s_consume_byte_count,

    // Connections whose lookups, consumes and inserts wait for a walk
    input wire              hold_accept,
    input wire [CONN_W-1:0] hold_accept_conn,
    input wire              hold_engine,
    input wire [CONN_W-1:0] hold_engine_conn,

    // Operation from the fetch engine
    input  wire                      s_op_valid,
    output wire                      s_op_ready,
    input  wire [               1:0] s_op_code,
    input  wire [        CONN_W-1:0] s_op_conn,
    input  wire [    `VTR_GEN_W-1:0] s_op_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_op_seq,    // limit of a walk
    input  wire                      s_op_cqe,    // the walk writes completions
    output reg                       m_op_done,

    // Fetched descriptor from the receive fetch, inserted or flushed at once
    input  wire                      s_fill_valid,
    output wire                      s_fill_ready,
    input  wire                      s_fill_flush,
    input  wire [        CONN_W-1:0] s_fill_conn,
    input  wire [    `VTR_GEN_W-1:0] s_fill_gen,
    input  wire [`VTR_MSG_SEQ_W-1:0] s_fill_seq,
    input  wire [     `VTR_CQ_W-1:0] s_fill_cq,
    input  wire [             191:0] s_fill_desc,
    input  wire [         TAG_W-1:0] s_fill_tag,
    output wire                      m_fill_valid,
    output wire                      m_fill_full,
    output wire [        CONN_W-1:0] m_fill_conn,
    output wire [    `VTR_GEN_W-1:0] m_fill_gen,
    output wire [`VTR_MSG_SEQ_W-1:0] m_fill_seq,
    output wire [         TAG_W-1:0] m_fill_tag,

    // Done index read, one cycle latency
    input  wire                      s_state_read,
    input  wire [        CONN_W-1:0] s_state_conn,
    output wire [`VTR_MSG_SEQ_W-1:0] m_state_rq_done,

    // Look index read by the receive fetch, one cycle latency
    input  wire                      s_look_index_read,
    input  wire [        CONN_W-1:0] s_look_index_conn,
    output wire [`VTR_MSG_SEQ_W-1:0] m_look_index,

    // Completions
    output wire             m_cqe_valid,
    input  wire             m_cqe_ready,
    output wire [CQE_W-1:0] m_cqe_data,

    // Entries freed, and connections whose fetch credit came back
    output reg               m_freed,
    output reg               m_freed_own,
    output reg  [CONN_W-1:0] m_freed_conn,
    output wire              m_recheck_valid,
    input  wire              m_recheck_ready,
    output wire [CONN_W-1:0] m_recheck_conn
);

  localparam SEQ_W = `VTR_MSG_SEQ_W;
  localparam DATA_W = `VTR_CQ_W + 192;

  localparam OP_WALK = 2'd2;  // else clear the done and look indices

  localparam CODE_LOOK = 2'd0;
  localparam CODE_INSERT = 2'd1;
  localparam CODE_REMOVE = 2'd2;
  localparam CODE_PASS = 2'd3;

  // Operation kinds carried through the cache
  localparam KIND_LOOK = 3'd0;
  localparam KIND_CONSUME = 3'd1;
  localparam KIND_INSERT = 3'd2;
  localparam KIND_FLUSH = 3'd3;
  localparam KIND_STEP = 3'd4;
  localparam KIND_CLEAR = 3'd5;

  localparam CLIENT_LOOK = 2'd0;
  localparam CLIENT_CONSUME = 2'd1;
  localparam CLIENT_ENGINE = 2'd2;
  localparam CLIENT_FILL = 2'd3;

  localparam W_IDLE = 2'd0;
  localparam W_DRAIN = 2'd1;
  localparam W_STEP = 2'd2;
  localparam W_WAIT = 2'd3;

  localparam CQE_DEPTH = 4;
  localparam LOOK_DEPTH = 8;  // lookups in the cache and answers waiting
  localparam LOOK_COUNT_W = $clog2(LOOK_DEPTH + 1);
  localparam CQE_COUNT_W = $clog2(CQE_DEPTH + 1);

  localparam CONTEXT_W = 3 + CONN_W + `VTR_GEN_W + SEQ_W + `VTR_LEN_W + 1 + TAG_W;

  // ==========================================================================
  // WALKER
  // ==========================================================================

  reg  [            1:0] walk_state_reg;
  reg  [     CONN_W-1:0] walk_conn_reg;
  reg  [ `VTR_GEN_W-1:0] walk_gen_reg;
  reg  [      SEQ_W-1:0] walk_seq_reg;
  reg  [      SEQ_W-1:0] walk_limit_reg;
  reg                    walk_cqe_reg;
  reg                    walk_load_reg;  // done index read in flight
  wire [      SEQ_W-1:0] walk_rq_done;

  // ==========================================================================
  // CLIENT PICK
  // ==========================================================================

  reg  [            1:0] last_client_reg;
  reg [LOOK_COUNT_W-1:0] look_flight_reg;  // lookups in the cache
  wire [LOOK_COUNT_W-1:0] look_waiting;  // answers not yet taken
  wire                   look_room;
  reg                    engine_busy_reg;  // an engine operation is in the pipeline
  reg                    stage1_cqe_reg;  // may write a completion
  reg                    stage2_cqe_reg;
  reg                    stage3_cqe_reg;
  reg                    stage1_state_reg;  // may write the done index
  reg                    stage2_state_reg;
  reg                    stage3_state_reg;
  reg                    stage1_fill_reg;  // an insert or flush of a fetched descriptor
  reg                    stage2_fill_reg;
  reg                    stage3_fill_reg;
  wire [CQE_COUNT_W-1:0] cqe_count;
  wire                   cqe_room;
  wire                   look_held;
  wire                   consume_held;
  wire                   fill_held;
  wire                   look_request;
  wire                   consume_request;
  wire                   engine_request;
  wire                   fill_request;
  wire                   walk_request;
  reg  [            1:0] pick;
  reg                    pick_valid;

  // A completion is written without a ready, so an operation that may write
  // one starts only when the queue has room for it and for those ahead.
  assign cqe_room = ({1'b0, cqe_count} + {{CQE_COUNT_W{1'b0}}, stage1_cqe_reg} +
      {{CQE_COUNT_W{1'b0}}, stage2_cqe_reg} + {{CQE_COUNT_W{1'b0}}, stage3_cqe_reg}) <
      CQE_DEPTH[CQE_COUNT_W:0];

  function held_by;
    input [CONN_W-1:0] conn;
    begin
      held_by = (hold_accept && conn == hold_accept_conn) ||
          (hold_engine && conn == hold_engine_conn);
    end
  endfunction

  assign look_held = held_by(s_look_conn);
  assign consume_held = held_by(s_consume_conn);
  assign fill_held = held_by(s_fill_conn);
  // A lookup starts only when its answer will find room, so the cache result
  // never waits.
  assign look_room = ({1'b0, look_flight_reg} + {1'b0, look_waiting}) < LOOK_DEPTH[LOOK_COUNT_W:0];
  assign look_request = init_done && s_look_valid && !look_held && look_room;
  assign consume_request = init_done && s_consume_valid && !consume_held && cqe_room &&
      (walk_state_reg == W_IDLE);
  assign walk_request = (walk_state_reg == W_STEP) && (walk_seq_reg != walk_limit_reg) && cqe_room;
  assign engine_request = walk_request ||
      (init_done && s_op_valid && (s_op_code != OP_WALK) && (walk_state_reg == W_IDLE) &&
       !engine_busy_reg);
  assign fill_request = init_done && s_fill_valid && !fill_held && (cqe_room || !s_fill_flush);

  // Lookups, consumes and engine operations take turns. Inserts take the
  // cycles they leave.
  always @* begin
    pick_valid = 1'b1;
    pick = CLIENT_LOOK;
    case (last_client_reg)
      CLIENT_LOOK: begin
        if (consume_request) pick = CLIENT_CONSUME;
        else if (engine_request) pick = CLIENT_ENGINE;
        else if (look_request) pick = CLIENT_LOOK;
        else if (fill_request) pick = CLIENT_FILL;
        else pick_valid = 1'b0;
      end
      CLIENT_CONSUME: begin
        if (engine_request) pick = CLIENT_ENGINE;
        else if (look_request) pick = CLIENT_LOOK;
        else if (consume_request) pick = CLIENT_CONSUME;
        else if (fill_request) pick = CLIENT_FILL;
        else pick_valid = 1'b0;
      end
      default: begin
        if (look_request) pick = CLIENT_LOOK;
        else if (consume_request) pick = CLIENT_CONSUME;
        else if (engine_request) pick = CLIENT_ENGINE;
        else if (fill_request) pick = CLIENT_FILL;
        else pick_valid = 1'b0;
      end
    endcase
  end

  wire take_look;
  wire take_consume;
  wire take_engine;
  wire take_fill;
  wire take_walk_step;
  wire take_walk;

  assign take_look = pick_valid && pick == CLIENT_LOOK;
  assign take_consume = pick_valid && pick == CLIENT_CONSUME;
  assign take_engine = pick_valid && pick == CLIENT_ENGINE;
  assign take_fill = pick_valid && pick == CLIENT_FILL;
  assign take_walk_step = take_engine && walk_request;
  assign take_walk = init_done && s_op_valid && (s_op_code == OP_WALK) &&
      (walk_state_reg == W_IDLE) && !engine_busy_reg;

  assign s_look_ready = take_look;
  assign s_consume_ready = take_consume;
  assign s_fill_ready = take_fill;
  assign s_op_ready = (take_engine && !walk_request) || take_walk;

  // ==========================================================================
  // CACHE REQUEST
  // ==========================================================================

  reg                  cache_valid;
  reg [           1:0] cache_code;
  reg [           2:0] cache_kind;
  reg [    CONN_W-1:0] cache_conn;
  reg [`VTR_GEN_W-1:0] cache_gen;
  reg [     SEQ_W-1:0] cache_seq;
  reg [`VTR_LEN_W-1:0] cache_bytes;
  reg                  cache_cqe;

  always @* begin
    cache_valid = take_look || take_consume || take_engine || take_fill;
    cache_code  = CODE_LOOK;
    cache_kind  = KIND_LOOK;
    cache_conn  = s_look_conn;
    cache_gen   = s_look_gen;
    cache_seq   = s_look_seq;
    cache_bytes = s_consume_byte_count;
    cache_cqe   = 1'b0;
    if (take_fill) begin
      cache_code = s_fill_flush ? CODE_PASS : CODE_INSERT;
      cache_kind = s_fill_flush ? KIND_FLUSH : KIND_INSERT;
      cache_conn = s_fill_conn;
      cache_gen  = s_fill_gen;
      cache_seq  = s_fill_seq;
      cache_cqe  = s_fill_flush;
    end
    if (take_consume) begin
      cache_code = CODE_REMOVE;
      cache_kind = KIND_CONSUME;
      cache_conn = s_consume_conn;
      cache_gen  = s_consume_gen;
      cache_seq  = s_consume_seq;
      cache_cqe  = 1'b1;
    end
    if (take_walk_step) begin
      cache_code = CODE_REMOVE;
      cache_kind = KIND_STEP;
      cache_conn = walk_conn_reg;
      cache_gen  = walk_gen_reg;
      cache_seq  = walk_seq_reg;
      cache_cqe  = walk_cqe_reg;
    end else if (take_engine) begin
      cache_conn = s_op_conn;
      cache_gen  = s_op_gen;
      cache_seq  = s_op_seq;
      cache_code = CODE_PASS;
      cache_kind = KIND_CLEAR;
    end
  end

  // ==========================================================================
  // CACHE
  // ==========================================================================

  wire                 result_valid;
  wire                 result_hit;
  wire                 result_own;
  wire                 result_full;
  wire [   DATA_W-1:0] result_data;
  wire [CONTEXT_W-1:0] result_context;

  vtr_wq_rcache #(
      .CONN_W   (CONN_W),
      .ENTRIES  (SETS * WAYS),
      .DATA_W   (DATA_W),
      .CONTEXT_W(CONTEXT_W)
  ) u_cache (
      .clk(clk),
      .rst(rst),
      .clear_valid(clear_valid && ({1'b0, clear_index} < CONN_COUNT[CLEAR_W:0])),
      .clear_conn(clear_index[CONN_W-1:0]),
      .s_valid(cache_valid),
      .s_code(cache_code),
      .s_conn(cache_conn),
      .s_gen(cache_gen),
      .s_seq(cache_seq),
      .s_data({s_fill_cq, s_fill_desc}),
      .s_context({
        cache_kind, cache_conn, cache_gen, cache_seq, cache_bytes, cache_cqe, s_fill_tag
      }),
      .m_valid(result_valid),
      .m_hit(result_hit),
      .m_own(result_own),
      .m_full(result_full),
      .m_data(result_data),
      .m_context(result_context)
  );

  wire [           2:0] result_kind;
  wire [    CONN_W-1:0] result_conn;
  wire [`VTR_GEN_W-1:0] result_gen;
  wire [     SEQ_W-1:0] result_seq;
  wire [`VTR_LEN_W-1:0] result_bytes;
  wire                  result_cqe;
  wire [     TAG_W-1:0] result_tag;

  assign {result_kind, result_conn, result_gen, result_seq, result_bytes, result_cqe, result_tag} =
      result_context;

  // ==========================================================================
  // RESULT
  // ==========================================================================

  reg                  cqe_push;
  reg [ `VTR_ST_W-1:0] cqe_status;
  reg [`VTR_LEN_W-1:0] cqe_bytes;
  reg                  state_we;
  reg [     SEQ_W-1:0] state_wdata;
  reg                  freed;

  always @* begin
    cqe_push    = 1'b0;
    cqe_status  = `VTR_ST_FLUSHED;
    cqe_bytes   = {`VTR_LEN_W{1'b0}};
    state_we    = 1'b0;
    state_wdata = result_seq + 1'b1;
    freed       = 1'b0;
    if (result_valid) begin
      case (result_kind)
        KIND_CONSUME: begin
          cqe_push   = result_hit;
          cqe_status = `VTR_ST_SUCCESS;
          cqe_bytes  = result_bytes;
          state_we   = result_hit;
          freed      = result_hit;
        end
        KIND_FLUSH: begin
          cqe_push = 1'b1;
          state_we = 1'b1;
        end
        KIND_STEP: begin
          cqe_push = result_hit && result_cqe;
          state_we = result_hit;
          freed    = result_hit;
        end
        KIND_CLEAR: begin
          state_we    = 1'b1;
          state_wdata = {SEQ_W{1'b0}};
        end
        default: begin
        end
      endcase
    end
  end

  // LOOK INDEX
  // The sequence after the newest descriptor a lookup has hit. It only moves
  // forward, because admission can look up a later SEND before an earlier
  // one. The index is read at the take and compared at the result, three
  // cycles later, so the writes of those three cycles, which the read
  // missed, are forwarded from a history of the last three writes, the
  // newest first.
  reg                   look_read_reg;
  reg  [     SEQ_W-1:0] look_old_reg;
  wire [     SEQ_W-1:0] look_old;
  wire [     SEQ_W-1:0] look_base;
  wire [     SEQ_W-1:0] look_new;
  wire [     SEQ_W-1:0] look_step;
  wire                  look_move;
  reg                   look_we;
  reg  [     SEQ_W-1:0] look_wdata;
  reg                   look_recent_reg;
  reg  [    CONN_W-1:0] look_recent_conn_reg;
  reg  [     SEQ_W-1:0] look_recent_value_reg;
  reg                   look_older_reg;
  reg  [    CONN_W-1:0] look_older_conn_reg;
  reg  [     SEQ_W-1:0] look_older_value_reg;
  reg                   look_oldest_reg;
  reg  [    CONN_W-1:0] look_oldest_conn_reg;
  reg  [     SEQ_W-1:0] look_oldest_value_reg;
  reg  [     SEQ_W-1:0] look_read_value_reg;
  wire                  look_write;
  wire [    CONN_W-1:0] look_waddr;
  wire [     SEQ_W-1:0] look_wvalue;

  assign look_base = (look_recent_reg && look_recent_conn_reg == result_conn) ?
      look_recent_value_reg :
      ((look_older_reg && look_older_conn_reg == result_conn) ? look_older_value_reg :
       ((look_oldest_reg && look_oldest_conn_reg == result_conn) ? look_oldest_value_reg :
        look_old_reg));
  assign look_new = result_seq + 1'b1;
  assign look_step = look_new - look_base;
  assign look_move = result_valid && result_kind == KIND_LOOK && result_hit &&
      look_step != {SEQ_W{1'b0}} && !look_step[SEQ_W-1];

  always @* begin
    look_we    = 1'b0;
    look_wdata = look_new;
    if (look_move) begin
      look_we = 1'b1;
    end
    if (result_valid && result_kind == KIND_CLEAR) begin
      look_we    = 1'b1;
      look_wdata = {SEQ_W{1'b0}};
    end
  end

  // LOOKUP ANSWERS
  // An answer goes out in the cycle of the cache result when none waits
  // ahead of it, and otherwise queues behind them.
  wire                                 look_result;
  wire                                 queue_valid;
  wire [1+64+32+`VTR_LEN_W-1:0] queue_data;
  wire [1+64+32+`VTR_LEN_W-1:0] result_answer;

  assign look_result = result_valid && result_kind == KIND_LOOK;
  assign result_answer = {
    result_hit,
    result_data[`VTR_RDESC_ADDR],
    result_data[`VTR_RDESC_KEY],
    result_data[`VTR_RDESC_LENGTH]
  };
  assign m_look_valid = queue_valid || look_result;
  assign {m_look_hit, m_look_addr, m_look_key, m_look_length} = queue_valid ? queue_data :
      result_answer;

  vtr_fifo #(
      .WIDTH  (1 + 64 + 32 + `VTR_LEN_W),
      .DEPTH  (LOOK_DEPTH),
      .STORAGE("FLOP")
  ) u_look_answers (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (look_result && (queue_valid || !m_look_ready)),
      .s_ready    (),  // room is held by look_room
      .s_data     (result_answer),
      .m_valid    (queue_valid),
      .m_ready    (m_look_ready),
      .m_data     (queue_data),
      .count      (look_waiting),
      .almost_full()
  );

  // INSERT RESULT
  // A refusal goes back in the cycle of the cache result, because the cache
  // refuses the connection's inserts only for the three cycles after it.
  assign m_fill_valid = result_valid && stage3_fill_reg;
  assign m_fill_full  = result_kind == KIND_INSERT && result_full;
  assign m_fill_conn  = result_conn;
  assign m_fill_gen   = result_gen;
  assign m_fill_seq   = result_seq;
  assign m_fill_tag   = result_tag;

  always @(posedge clk) begin
    look_read_reg <= take_look;
    look_old_reg  <= look_read_value_reg;
    if (look_read_reg) begin
      look_read_value_reg <= look_old;
    end
    if (rst) begin
      look_recent_reg <= 1'b0;
      look_older_reg  <= 1'b0;
      look_oldest_reg <= 1'b0;
    end else begin
      look_recent_reg <= look_write;
      look_older_reg  <= look_recent_reg;
      look_oldest_reg <= look_older_reg;
    end
    look_recent_conn_reg  <= look_waddr;
    look_recent_value_reg <= look_wvalue;
    look_older_conn_reg   <= look_recent_conn_reg;
    look_older_value_reg  <= look_recent_value_reg;
    look_oldest_conn_reg  <= look_older_conn_reg;
    look_oldest_value_reg <= look_older_value_reg;
  end

  always @(posedge clk) begin
    m_op_done    <= 1'b0;
    m_freed      <= freed;
    m_freed_own  <= result_own;
    m_freed_conn <= result_conn;
    if (rst) begin
      last_client_reg  <= CLIENT_LOOK;
      look_flight_reg  <= {LOOK_COUNT_W{1'b0}};
      engine_busy_reg  <= 1'b0;
      stage1_cqe_reg   <= 1'b0;
      stage2_cqe_reg   <= 1'b0;
      stage3_cqe_reg   <= 1'b0;
      stage1_state_reg <= 1'b0;
      stage2_state_reg <= 1'b0;
      stage3_state_reg <= 1'b0;
      stage1_fill_reg  <= 1'b0;
      stage2_fill_reg  <= 1'b0;
      stage3_fill_reg  <= 1'b0;
      m_freed          <= 1'b0;
      walk_state_reg   <= W_IDLE;
      walk_load_reg    <= 1'b0;
    end else begin
      if (pick_valid) begin
        last_client_reg <= pick;
      end
      stage1_cqe_reg   <= cache_valid && cache_cqe;
      stage2_cqe_reg   <= stage1_cqe_reg;
      stage3_cqe_reg   <= stage2_cqe_reg;
      stage1_state_reg <= cache_valid && (cache_kind != KIND_LOOK && cache_kind != KIND_INSERT);
      stage2_state_reg <= stage1_state_reg;
      stage3_state_reg <= stage2_state_reg;
      stage1_fill_reg  <= take_fill;
      stage2_fill_reg  <= stage1_fill_reg;
      stage3_fill_reg  <= stage2_fill_reg;

      look_flight_reg <= look_flight_reg + {{(LOOK_COUNT_W - 1) {1'b0}}, take_look} -
          {{(LOOK_COUNT_W - 1) {1'b0}}, look_result};
      if (take_engine && !take_walk_step) begin
        engine_busy_reg <= 1'b1;
      end

      if (result_valid && result_kind == KIND_CLEAR) begin
        engine_busy_reg <= 1'b0;
        m_op_done       <= 1'b1;
      end

      // WALK
      // The walk starts once no write of the done index is in flight, and
      // holds consumes off until it ends, so it starts from the final index
      // and no completion of the ring passes it.
      walk_load_reg <= 1'b0;
      case (walk_state_reg)
        W_IDLE: begin
          if (take_walk) begin
            walk_conn_reg  <= s_op_conn;
            walk_gen_reg   <= s_op_gen;
            walk_limit_reg <= s_op_seq;
            walk_cqe_reg   <= s_op_cqe;
            walk_state_reg <= W_DRAIN;
          end
        end
        W_DRAIN: begin
          if (walk_load_reg) begin
            walk_seq_reg   <= walk_rq_done;
            walk_state_reg <= W_STEP;
          end else if (!stage1_state_reg && !stage2_state_reg && !stage3_state_reg &&
                       !state_we) begin
            walk_load_reg <= 1'b1;
          end
        end
        W_STEP: begin
          if (walk_seq_reg == walk_limit_reg) begin
            m_op_done      <= 1'b1;
            walk_state_reg <= W_IDLE;
          end else if (take_walk_step) begin
            walk_state_reg <= W_WAIT;
          end
        end
        default: begin
          if (result_valid && result_kind == KIND_STEP) begin
            if (result_hit) begin
              walk_seq_reg   <= walk_seq_reg + 1'b1;
              walk_state_reg <= W_STEP;
            end else begin
              m_op_done      <= 1'b1;
              walk_state_reg <= W_IDLE;
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // RECEIVE DONE INDEX
  // ==========================================================================

  // Two copies written alike: one read by the engine and the query, one by
  // the walk.
  wire              state_clear;
  wire              state_write;
  wire [CONN_W-1:0] state_waddr;
  wire [ SEQ_W-1:0] state_wvalue;

  assign state_clear  = clear_valid && ({1'b0, clear_index} < CONN_COUNT[CLEAR_W:0]);
  assign state_write  = state_clear || state_we;
  assign state_waddr  = state_clear ? clear_index[CONN_W-1:0] : result_conn;
  assign state_wvalue = state_clear ? {SEQ_W{1'b0}} : state_wdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SEQ_W)
  ) u_done_read (
      .clk  (clk),
      .rst  (rst),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(state_wvalue),
      .re   (s_state_read),
      .raddr(s_state_conn),
      .rdata(m_state_rq_done)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SEQ_W)
  ) u_done_walk (
      .clk  (clk),
      .rst  (rst),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(state_wvalue),
      .re   (walk_state_reg == W_DRAIN && !walk_load_reg),
      .raddr(walk_conn_reg),
      .rdata(walk_rq_done)
  );

  // Two copies of the look index: one read by the receive fetch, one by
  // lookups.

  assign look_write  = state_clear || look_we;
  assign look_waddr  = state_clear ? clear_index[CONN_W-1:0] : result_conn;
  assign look_wvalue = state_clear ? {SEQ_W{1'b0}} : look_wdata;

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SEQ_W)
  ) u_look_read (
      .clk  (clk),
      .rst  (rst),
      .we   (look_write),
      .waddr(look_waddr),
      .wdata(look_wvalue),
      .re   (s_look_index_read),
      .raddr(s_look_index_conn),
      .rdata(m_look_index)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(SEQ_W)
  ) u_look_update (
      .clk  (clk),
      .rst  (rst),
      .we   (look_write),
      .waddr(look_waddr),
      .wdata(look_wvalue),
      .re   (take_look),
      .raddr(s_look_conn),
      .rdata(look_old)
  );

  // ==========================================================================
  // COMPLETIONS
  // ==========================================================================

  // A completion goes out in the cycle of its result when none waits ahead
  // of it, and otherwise queues behind them.
  wire             cqe_space;
  wire             cqe_queue_valid;
  wire [CQE_W-1:0] cqe_queue_data;
  wire [CQE_W-1:0] cqe_result;

  assign cqe_result = {
    result_conn,
    result_gen,
    result_data[192+:`VTR_CQ_W],
    1'b1,
    `VTR_CQE_OP_RECV,
    cqe_status,
    result_data[`VTR_RDESC_WR_ID],
    cqe_bytes,
    result_seq
  };
  assign m_cqe_valid = cqe_queue_valid || cqe_push;
  assign m_cqe_data = cqe_queue_valid ? cqe_queue_data : cqe_result;

  vtr_fifo #(
      .WIDTH  (CQE_W),
      .DEPTH  (CQE_DEPTH),
      .STORAGE("FLOP")
  ) u_cqe_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (cqe_push && (cqe_queue_valid || !m_cqe_ready)),
      .s_ready    (cqe_space),
      .s_data     (cqe_result),
      .m_valid    (cqe_queue_valid),
      .m_ready    (m_cqe_ready),
      .m_data     (cqe_queue_data),
      .count      (cqe_count),
      .almost_full()
  );

  // ==========================================================================
  // FETCH RECHECK
  // ==========================================================================

  // A lookup that moves the look index returns fetch credit, so the receive
  // fetch looks at the connection again. Connections merge while they wait, so the
  // queue never refuses.
  wire recheck_push;
  wire recheck_space;

  assign recheck_push = look_move;

  vtr_wq_wake #(
      .CONN_COUNT(CONN_COUNT)
  ) u_recheck (
      .clk    (clk),
      .rst    (rst),
      .s_valid(recheck_push),
      .s_ready(recheck_space),
      .s_conn (result_conn),
      .s_cause(`VTR_WAKE_DOORBELL),
      .m_valid(m_recheck_valid),
      .m_ready(m_recheck_ready),
      .m_conn (m_recheck_conn),
      .m_cause()
  );

endmodule
