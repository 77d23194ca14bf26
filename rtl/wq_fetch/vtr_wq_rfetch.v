// Receive ring fetch: several descriptor reads in flight per ring, reordered and inserted in ring order.
`include "vtr_defs.vh"

module vtr_wq_rfetch #(
    parameter CONN_COUNT = 4096,
    parameter COOKIES = 16,  // power of two, 4 to 64
    parameter CLEAR_W = 13,
    parameter CONN_W = $clog2(CONN_COUNT),  // derived
    parameter COOKIE_W = $clog2(COOKIES)  // derived
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    input wire [`VTR_CREDIT_W-1:0] cfg_recv_credit,

    // Initialization sweep
    input wire               clear_valid,
    input wire [CLEAR_W-1:0] clear_index,

    // Ring changes from the engine, at most one a cycle, always taken
    input wire                  s_ring_valid,
    input wire [           1:0] s_ring_code,
    input wire [    CONN_W-1:0] s_ring_conn,
    input wire [`VTR_GEN_W-1:0] s_ring_gen,
    input wire [          63:0] s_ring_base,
    input wire [           3:0] s_ring_log,
    input wire [ `VTR_CQ_W-1:0] s_ring_cq,
    input wire [          15:0] s_ring_index,

    // Connections whose receive credit came back
    input  wire              s_recheck_valid,
    output wire              s_recheck_ready,
    input  wire [CONN_W-1:0] s_recheck_conn,

    // Entry freed in the receive cache, and whether it was a connection's own
    input wire              freed,
    input wire              freed_own,
    input wire [CONN_W-1:0] freed_conn,

    // Look index read, one cycle latency
    output wire              m_look_read,
    output wire [CONN_W-1:0] m_look_conn,
    input  wire [      15:0] s_look_index,

    // Descriptor reads
    output reg                 m_ar_valid,
    input  wire                m_ar_ready,
    output reg  [        63:0] m_ar_addr,
    output reg  [         8:0] m_ar_bytes,
    output reg  [COOKIE_W-1:0] m_ar_cookie,
    input  wire                s_r_valid,
    output wire                s_r_ready,
    input  wire [COOKIE_W-1:0] s_r_cookie,
    input  wire [       511:0] s_r_data,
    input  wire                s_r_last,
    input  wire                s_r_error,

    // Descriptors to the receive cache
    output wire                  m_fill_valid,
    input  wire                  m_fill_ready,
    output wire                  m_fill_flush,
    output wire [    CONN_W-1:0] m_fill_conn,
    output wire [`VTR_GEN_W-1:0] m_fill_gen,
    output wire [          15:0] m_fill_seq,
    output wire [ `VTR_CQ_W-1:0] m_fill_cq,
    output wire [         191:0] m_fill_desc,
    output wire [  COOKIE_W-1:0] m_fill_tag,
    input  wire                  s_result_valid,
    input  wire                  s_result_full,
    input  wire [    CONN_W-1:0] s_result_conn,
    input  wire [`VTR_GEN_W-1:0] s_result_gen,
    input  wire [          15:0] s_result_seq,
    input  wire [  COOKIE_W-1:0] s_result_tag,

    // Host read errors, taken by the engine with their beat
    output wire                  m_fault_valid,
    input  wire                  m_fault_ready,
    output wire [    CONN_W-1:0] m_fault_conn,
    output wire [`VTR_GEN_W-1:0] m_fault_gen,

    // Reads of the connection being destroyed are still in flight
    output wire m_destroy_busy
);

  localparam SEQ_W = 16;
  localparam RING_DESTROY = 2'd3;

  // The ring codes are the first four operations.
  localparam OP_CREATE = 3'd0;
  localparam OP_PROD = 3'd1;
  localparam OP_ERROR = 3'd2;
  localparam OP_DESTROY = 3'd3;
  localparam OP_WIND = 3'd4;
  localparam OP_CHECK = 3'd5;
  localparam OP_UNPARK = 3'd6;
  localparam OP_RETRY = 3'd7;

  // Ring state word
  localparam R_VALID = 0;
  localparam R_ERROR = 1;
  localparam R_PARKED = 2;
  localparam R_PARK_QUEUED = 3;
  localparam R_QUEUED = 4;
  localparam R_GEN = 5;
  localparam R_LOG = 13;
  localparam R_CQ = 17;
  localparam R_BASE = 27;
  localparam R_PROD = 91;
  localparam R_FETCH = 107;
  localparam RING_W = 123;

  localparam WIND_W = CONN_W + `VTR_GEN_W + SEQ_W;
  localparam WIND_DEPTH = 8;
  localparam WIND_COUNT_W = $clog2(WIND_DEPTH + 1);
  localparam [WIND_COUNT_W-1:0] WIND_ROOM = WIND_DEPTH - 5;  // four results in flight and a drop
  localparam STOP_W = CONN_W + 2;  // park queue and refusals on their way to it
  localparam RETIRE_DELAY = 4;

  integer                  k;

  // ==========================================================================
  // READ COOKIES
  // ==========================================================================

  // A cookie's read can be dropped (the ring was wound back), turned to
  // flushing (the connection entered error), and can have seen an error beat
  // and its last beat.
  reg     [   COOKIES-1:0] ck_busy_reg;
  reg     [   COOKIES-1:0] ck_fail_reg;
  reg     [   COOKIES-1:0] ck_flush_reg;
  reg     [   COOKIES-1:0] ck_error_reg;
  reg     [   COOKIES-1:0] ck_in_reg;

  reg     [    CONN_W-1:0] ck_conn_reg   [0:COOKIES-1];
  reg     [`VTR_GEN_W-1:0] ck_gen_reg    [0:COOKIES-1];
  reg     [ `VTR_CQ_W-1:0] ck_cq_reg     [0:COOKIES-1];
  reg     [     SEQ_W-1:0] ck_start_reg  [0:COOKIES-1];
  reg     [           3:0] ck_count_reg  [0:COOKIES-1];
  reg     [           1:0] ck_beats_reg  [0:COOKIES-1];
  reg     [           3:0] ck_bad_reg    [0:COOKIES-1];  // beats that came with an error

  reg     [  COOKIE_W-1:0] ck_free_index;
  reg                      ck_free_found;

  always @* begin
    ck_free_found = 1'b0;
    ck_free_index = {COOKIE_W{1'b0}};
    for (k = COOKIES - 1; k >= 0; k = k - 1) begin
      if (!ck_busy_reg[k]) begin
        ck_free_found = 1'b1;
        ck_free_index = k[COOKIE_W-1:0];
      end
    end
  end

  function [COOKIES-1:0] cookies_of;
    input [CONN_W-1:0] conn;
    integer j;
    begin
      for (j = 0; j < COOKIES; j = j + 1) begin
        cookies_of[j] = ck_busy_reg[j] && ck_conn_reg[j] == conn;
      end
    end
  endfunction

  // ==========================================================================
  // OPERATION PICK
  // ==========================================================================

  wire                  wind_valid;
  wire                  wind_pop;
  wire [    CONN_W-1:0] wind_conn;
  wire [`VTR_GEN_W-1:0] wind_gen;
  wire [     SEQ_W-1:0] wind_index;
  wire                  park_valid;
  wire                  park_pop;
  wire [    CONN_W-1:0] park_conn;
  wire                  own_valid;
  wire                  own_pop;
  wire [    CONN_W-1:0] own_conn;
  wire                  retry_valid;
  wire                  retry_pop;
  wire [    CONN_W-1:0] retry_conn;
  reg  [    STOP_W-1:0] unpark_credit_reg;

  wire                  take_wind;
  wire                  take_own;
  wire                  take_recheck;
  wire                  take_unpark;
  wire                  take_retry;

  assign take_wind = init_done && !s_ring_valid && wind_valid;
  assign take_own = init_done && !s_ring_valid && !wind_valid && own_valid;
  assign take_recheck = init_done && !s_ring_valid && !wind_valid && !own_valid && s_recheck_valid;
  assign take_unpark = init_done && !s_ring_valid && !wind_valid && !own_valid &&
      !s_recheck_valid && park_valid && unpark_credit_reg != {STOP_W{1'b0}};
  assign take_retry = init_done && !s_ring_valid && !wind_valid && !own_valid &&
      !s_recheck_valid && !take_unpark && retry_valid && ck_free_found && !m_ar_valid;

  assign wind_pop = take_wind;
  assign own_pop = take_own;
  assign s_recheck_ready = take_recheck;
  assign park_pop = take_unpark;
  assign retry_pop = take_retry;

  reg                  pick_valid;
  reg [           2:0] pick_op;
  reg                  pick_queued;  // an unpark that spent a credit
  reg [    CONN_W-1:0] pick_conn;
  reg [`VTR_GEN_W-1:0] pick_gen;
  reg [     SEQ_W-1:0] pick_index;

  always @* begin
    pick_valid = s_ring_valid || take_wind || take_own || take_recheck || take_unpark || take_retry;
    pick_op = {1'b0, s_ring_code};
    pick_queued = 1'b0;
    pick_conn = s_ring_conn;
    pick_gen = s_ring_gen;
    pick_index = s_ring_index;
    if (!s_ring_valid) begin
      if (take_wind) begin
        pick_op    = OP_WIND;
        pick_conn  = wind_conn;
        pick_gen   = wind_gen;
        pick_index = wind_index;
      end else if (take_own) begin
        pick_op   = OP_UNPARK;
        pick_conn = own_conn;
      end else if (take_recheck) begin
        pick_op   = OP_CHECK;
        pick_conn = s_recheck_conn;
      end else if (take_unpark) begin
        pick_op     = OP_UNPARK;
        pick_queued = 1'b1;
        pick_conn   = park_conn;
      end else begin
        pick_op   = OP_RETRY;
        pick_conn = retry_conn;
      end
    end
  end

  // ==========================================================================
  // RING STATE PIPELINE
  // ==========================================================================

  // The ring state is read when an operation is picked, updated in the next
  // cycle and written in the cycle after. The RAM returns the old word for a
  // connection written in the cycle it is read, so the two words written
  // last are forwarded by connection, the newer first.
  reg                   op_valid_reg;
  reg  [           2:0] op_code_reg;
  reg                   op_queued_reg;
  reg  [    CONN_W-1:0] op_conn_reg;
  reg  [`VTR_GEN_W-1:0] op_gen_reg;
  reg  [     SEQ_W-1:0] op_index_reg;
  reg  [          63:0] op_base_reg;
  reg  [           3:0] op_log_reg;
  reg  [ `VTR_CQ_W-1:0] op_cq_reg;

  reg                   write_reg;
  reg  [    CONN_W-1:0] write_conn_reg;
  reg  [    RING_W-1:0] write_word_reg;
  reg                   history_reg;
  reg  [    CONN_W-1:0] history_conn_reg;
  reg  [    RING_W-1:0] history_word_reg;
  wire [    RING_W-1:0] ram_rdata;
  reg  [    RING_W-1:0] word;

  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= pick_valid;
    end
    op_code_reg   <= pick_op;
    op_queued_reg <= pick_queued;
    op_conn_reg   <= pick_conn;
    op_gen_reg    <= pick_gen;
    op_index_reg  <= pick_index;
    op_base_reg   <= s_ring_base;
    op_log_reg    <= s_ring_log;
    op_cq_reg     <= s_ring_cq;
  end

  assign m_look_read = pick_valid;
  assign m_look_conn = pick_conn;

  always @* begin
    if (write_reg && write_conn_reg == op_conn_reg) begin
      word = write_word_reg;
    end else if (history_reg && history_conn_reg == op_conn_reg) begin
      word = history_word_reg;
    end else begin
      word = ram_rdata;
    end
  end

  // UPDATE
  reg             ring_valid;
  reg             ring_error;
  reg             ring_parked;
  reg             ring_park_queued;
  reg             ring_queued;
  reg [SEQ_W-1:0] ring_prod;
  reg [SEQ_W-1:0] ring_fetch;
  reg             live;
  reg             mark_fail;
  reg             mark_flush;
  reg             park_push;

  always @* begin
    ring_valid       = word[R_VALID];
    ring_error       = word[R_ERROR];
    ring_parked      = word[R_PARKED];
    ring_park_queued = word[R_PARK_QUEUED];
    ring_queued      = word[R_QUEUED];
    ring_prod        = word[R_PROD+:SEQ_W];
    ring_fetch       = word[R_FETCH+:SEQ_W];
    live             = word[R_VALID] && word[R_GEN+:`VTR_GEN_W] == op_gen_reg;
    mark_fail        = 1'b0;
    mark_flush       = 1'b0;
    park_push        = 1'b0;
    if (op_valid_reg) begin
      case (op_code_reg)
        // Reads left by an incarnation that was never destroyed are dropped.
        OP_CREATE: begin
          ring_valid  = 1'b1;
          ring_error  = 1'b0;
          ring_parked = 1'b0;
          ring_prod   = {SEQ_W{1'b0}};
          ring_fetch  = {SEQ_W{1'b0}};
          mark_fail   = 1'b1;
        end
        OP_PROD: begin
          if (live) begin
            ring_prod = op_index_reg;
          end
        end
        OP_ERROR: begin
          if (live) begin
            ring_error  = 1'b1;
            ring_parked = 1'b0;
            mark_flush  = 1'b1;
          end
        end
        OP_DESTROY: begin
          if (live) begin
            ring_valid  = 1'b0;
            ring_error  = 1'b0;
            ring_parked = 1'b0;
            mark_fail   = 1'b1;
          end
        end
        OP_WIND: begin
          // Reads of the connection issued before this point carry
          // descriptors past the wound-back index, so their data is dropped.
          if (live) begin
            ring_fetch = op_index_reg;
            mark_fail  = 1'b1;
            if (!ring_error) begin
              ring_parked      = 1'b1;
              ring_park_queued = 1'b1;
              park_push        = !word[R_PARK_QUEUED];
            end
          end
        end
        // A ring unparked for its own entry keeps its place in the park
        // queue, and the credit it later spends there is given back.
        OP_UNPARK: begin
          ring_parked = 1'b0;
          if (op_queued_reg) begin
            ring_park_queued = 1'b0;
          end
        end
        OP_RETRY: begin
          ring_queued = 1'b0;
        end
        default: begin
        end
      endcase
    end
  end

  // FETCH SIZE
  // A read stops at the next 256-byte boundary of the ring and at the ring
  // end, which also keeps it inside one 4 KiB page.
  wire [SEQ_W-1:0] held;
  wire [SEQ_W-1:0] avail;
  wire [SEQ_W-1:0] room;
  wire [SEQ_W-1:0] mask;
  wire [SEQ_W-1:0] slot;
  wire [     16:0] to_end;
  wire [      3:0] count_avail;
  wire [      3:0] count_room;
  wire [      3:0] count_align;
  wire [      3:0] count_end;
  wire [      3:0] count_a;
  wire [      3:0] count_b;
  wire [      3:0] count_whole;
  wire [      3:0] count;
  wire             need;
  wire             issue;
  wire [SEQ_W-1:0] fetch_next;
  wire             more;
  wire             retry_push;

  function [3:0] clip8;
    input [16:0] value;
    begin
      clip8 = (value > 17'd8) ? 4'd8 : value[3:0];
    end
  endfunction

  assign held = ring_fetch - s_look_index;
  assign avail = ring_prod - ring_fetch;
  assign room = {{(SEQ_W - `VTR_CREDIT_W) {1'b0}}, cfg_recv_credit} - held;
  assign mask = ~({SEQ_W{1'b1}} << word[R_LOG+:4]);
  assign slot = ring_fetch & mask;
  assign to_end = (17'd1 << word[R_LOG+:4]) - {1'b0, slot};
  assign count_avail = clip8({1'b0, avail});
  assign count_room = ring_error ? 4'd8 : clip8({1'b0, room});
  assign count_align = 4'd8 - {1'b0, ring_fetch[2:0]};
  assign count_end = clip8(to_end);
  assign count_a = (count_avail < count_room) ? count_avail : count_room;
  assign count_b = (count_align < count_end) ? count_align : count_end;
  assign count_whole = (count_avail < count_b) ? count_avail : count_b;
  assign count = (count_a < count_b) ? count_a : count_b;

  // A read that the credit would cut short waits for more credit, unless
  // nothing of the ring is fetched ahead. Each lookup returns one
  // descriptor of credit, and reads of one or two descriptors would use up
  // the host port's descriptor reads in flight.
  assign need = op_valid_reg && ring_valid && !ring_parked && (ring_fetch != ring_prod) &&
      (ring_error || ((held < {{(SEQ_W - `VTR_CREDIT_W) {1'b0}}, cfg_recv_credit}) &&
                      (count == count_whole || held == {SEQ_W{1'b0}})));
  assign issue = need && ck_free_found && !m_ar_valid;
  assign fetch_next = ring_fetch + {12'd0, count};
  assign more = need && (!issue || ((fetch_next != ring_prod) &&
      (ring_error || (room > {12'd0, count}))));
  assign retry_push = more && !ring_queued;

  // WRITE
  wire [RING_W-1:0] new_word;
  wire              ram_clear;

  assign new_word = {
    issue ? fetch_next : ring_fetch,
    ring_prod,
    (op_code_reg == OP_CREATE) ? op_base_reg : word[R_BASE+:64],
    (op_code_reg == OP_CREATE) ? op_cq_reg : word[R_CQ+:`VTR_CQ_W],
    (op_code_reg == OP_CREATE) ? op_log_reg : word[R_LOG+:4],
    (op_code_reg == OP_CREATE) ? op_gen_reg : word[R_GEN+:`VTR_GEN_W],
    ring_queued || retry_push,
    ring_park_queued,
    ring_parked,
    ring_error,
    ring_valid
  };

  always @(posedge clk) begin
    if (rst) begin
      write_reg   <= 1'b0;
      history_reg <= 1'b0;
    end else begin
      write_reg   <= op_valid_reg;
      history_reg <= write_reg;
    end
    write_conn_reg   <= op_conn_reg;
    write_word_reg   <= new_word;
    history_conn_reg <= write_conn_reg;
    history_word_reg <= write_word_reg;
  end

  assign ram_clear = clear_valid && ({1'b0, clear_index} < CONN_COUNT[CLEAR_W:0]);

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(RING_W)
  ) u_ring_state (
      .clk  (clk),
      .rst  (rst),
      .we   (ram_clear || write_reg),
      .waddr(ram_clear ? clear_index[CONN_W-1:0] : write_conn_reg),
      .wdata(ram_clear ? {RING_W{1'b0}} : write_word_reg),
      .re   (pick_valid),
      .raddr(pick_conn),
      .rdata(ram_rdata)
  );

  // RETRY AND PARK QUEUES
  // A ring that still has work after its read, or found no free cookie,
  // waits in the retry queue. A ring wound back for a full cache set waits
  // in the park queue until an entry is freed. The queued bits in the ring
  // state keep each connection in a queue at most once.
  wire retry_ready;
  wire park_ready;

  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_retry_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (retry_push),
      .s_ready    (retry_ready),
      .s_data     (op_conn_reg),
      .m_valid    (retry_valid),
      .m_ready    (retry_pop),
      .m_data     (retry_conn),
      .count      (),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_park_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (park_push),
      .s_ready    (park_ready),
      .s_data     (op_conn_reg),
      .m_valid    (park_valid),
      .m_ready    (park_pop),
      .m_data     (park_conn),
      .count      (),
      .almost_full()
  );

  // ==========================================================================
  // READ ISSUE
  // ==========================================================================

  // Reads leave in issue order, which is ring order on each connection, and
  // their descriptors are inserted in the same order.
  wire                order_ready;
  wire                order_valid;
  wire                order_pop;
  wire [COOKIE_W-1:0] order_head;

  always @(posedge clk) begin
    if (rst) begin
      m_ar_valid <= 1'b0;
    end else begin
      if (m_ar_valid && m_ar_ready) begin
        m_ar_valid <= 1'b0;
      end
      if (issue) begin
        m_ar_valid <= 1'b1;
      end
    end
    if (issue) begin
      m_ar_addr   <= word[R_BASE+:64] + {43'd0, slot, 5'd0};
      m_ar_bytes  <= {count, 5'd0};
      m_ar_cookie <= ck_free_index;
    end
  end

  vtr_fifo #(
      .WIDTH  (COOKIE_W),
      .DEPTH  (COOKIES),
      .STORAGE("FLOP")
  ) u_order (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (issue),
      .s_ready    (order_ready),
      .s_data     (ck_free_index),
      .m_valid    (order_valid),
      .m_ready    (order_pop),
      .m_data     (order_head),
      .count      (),
      .almost_full()
  );

  // ==========================================================================
  // READ DATA
  // ==========================================================================

  // Beats are kept per cookie until the read is complete. The first error
  // beat of a read is taken only in the cycle the engine takes its fault, so
  // the connection enters error at the beat, as it did when the engine took
  // every beat, and nothing of the connection that the engine takes after
  // the beat is served as if it were not in error.
  wire beat_take;
  wire beat_report;

  assign beat_report = s_r_error && !ck_error_reg[s_r_cookie];
  assign m_fault_valid = init_done && s_r_valid && beat_report;
  assign m_fault_conn = ck_conn_reg[s_r_cookie];
  assign m_fault_gen = ck_gen_reg[s_r_cookie];
  assign s_r_ready = init_done && (!beat_report || m_fault_ready);
  assign beat_take = s_r_valid && s_r_ready;

  wire [       383:0] buffer_rdata;
  wire                buffer_read;
  wire [COOKIE_W+1:0] buffer_raddr;

  vtr_ram_1r1w #(
      .DEPTH(COOKIES * 4),
      .WIDTH(384)
  ) u_beats (
      .clk  (clk),
      .rst  (rst),
      .we   (beat_take),
      .waddr({s_r_cookie, ck_beats_reg[s_r_cookie]}),
      .wdata({s_r_data[447:256], s_r_data[191:0]}),
      .re   (buffer_read),
      .raddr(buffer_raddr),
      .rdata(buffer_rdata)
  );

  // ==========================================================================
  // INSERT
  // ==========================================================================

  // The head read is taken once all its beats are in. Its descriptors go to
  // the cache one a cycle: the first stage reads the beat, the second offers
  // the descriptor. A read whose data was dropped, or whose connection was
  // wound back meanwhile, offers nothing more.
  reg  [             3:0] head_index_reg;
  reg                     offer_valid_reg;
  reg                     offer_fresh_reg;
  reg                     offer_half_reg;
  reg                     offer_bad_reg;
  reg                     offer_last_reg;
  reg  [    COOKIE_W-1:0] offer_tag_reg;
  reg  [       SEQ_W-1:0] offer_seq_reg;
  reg  [           191:0] offer_desc_reg;
  wire [           191:0] offer_desc;
  wire                    offer_drop;
  wire                    offer_exit;
  wire                    head_ready;
  wire                    head_drop;
  wire                    head_wind;
  wire                    head_step;
  wire                    head_last;
  wire [             2:0] head_position;
  wire                    result_wind;
  reg  [WIND_COUNT_W-1:0] wind_count;
  wire                    wind_room;
  wire                    wind_push;
  wire [      WIND_W-1:0] wind_data;
  wire                    wind_ready;

  assign wind_room = wind_count <= WIND_ROOM;
  assign offer_desc = !offer_fresh_reg ? offer_desc_reg : offer_bad_reg ? 192'd0 :
      offer_half_reg ? buffer_rdata[383:192] : buffer_rdata[191:0];
  assign offer_drop = offer_valid_reg && ck_fail_reg[offer_tag_reg];
  assign offer_exit = offer_drop || (m_fill_valid && m_fill_ready);

  assign m_fill_valid = offer_valid_reg && !ck_fail_reg[offer_tag_reg] && wind_room;
  assign m_fill_flush = ck_flush_reg[offer_tag_reg];
  assign m_fill_conn = ck_conn_reg[offer_tag_reg];
  assign m_fill_gen = ck_gen_reg[offer_tag_reg];
  assign m_fill_seq = offer_seq_reg;
  assign m_fill_cq = ck_cq_reg[offer_tag_reg];
  assign m_fill_desc = offer_desc;
  assign m_fill_tag = offer_tag_reg;

  // A refused insert of a read not yet dropped winds its ring back to it.
  assign result_wind = s_result_valid && s_result_full && !ck_fail_reg[s_result_tag];

  // A read with an error beat is wound back only while its connection is
  // not yet flushing. Once it is, the read completes its descriptors as it
  // stands, with zeros for those of a failed beat, because a ring whose
  // reads always fail would otherwise be read again without end.
  wire head_error;

  assign head_error = ck_error_reg[order_head] && !ck_flush_reg[order_head];
  assign head_ready = init_done && order_valid && ck_in_reg[order_head];
  assign head_drop = head_ready && (ck_fail_reg[order_head] || head_error) &&
      !offer_valid_reg && !result_wind && wind_room;
  assign head_wind = head_drop && !ck_fail_reg[order_head];
  assign head_step = head_ready && !ck_fail_reg[order_head] && !head_error &&
      (!offer_valid_reg || offer_exit);
  assign head_last = head_index_reg == ck_count_reg[order_head] - 1'b1;
  assign head_position = {2'd0, ck_start_reg[order_head][0]} + head_index_reg[2:0];
  assign order_pop = head_drop || (head_step && head_last);
  assign buffer_read = head_step;
  assign buffer_raddr = {order_head, head_position[2:1]};

  assign wind_push = result_wind || head_wind;
  assign wind_data = result_wind ? {s_result_conn, s_result_gen, s_result_seq} :
      {ck_conn_reg[order_head], ck_gen_reg[order_head], ck_start_reg[order_head]};

  always @(posedge clk) begin
    if (rst) begin
      head_index_reg  <= 4'd0;
      offer_valid_reg <= 1'b0;
      offer_fresh_reg <= 1'b0;
    end else begin
      if (order_pop) begin
        head_index_reg <= 4'd0;
      end else if (head_step) begin
        head_index_reg <= head_index_reg + 1'b1;
      end
      if (head_step) begin
        offer_valid_reg <= 1'b1;
        offer_fresh_reg <= 1'b1;
      end else if (offer_exit) begin
        offer_valid_reg <= 1'b0;
      end else begin
        offer_fresh_reg <= 1'b0;
      end
    end
    if (head_step) begin
      offer_half_reg <= head_position[0];
      offer_bad_reg  <= ck_bad_reg[order_head][head_position[2:1]];
      offer_last_reg <= head_last;
      offer_tag_reg  <= order_head;
      offer_seq_reg  <= ck_start_reg[order_head] + {12'd0, head_index_reg};
    end
    if (!head_step) begin
      offer_desc_reg <= offer_desc;
    end
  end

  vtr_fifo #(
      .WIDTH  (WIND_W),
      .DEPTH  (WIND_DEPTH),
      .STORAGE("FLOP")
  ) u_wind_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (wind_push),
      .s_ready    (wind_ready),
      .s_data     (wind_data),
      .m_valid    (wind_valid),
      .m_ready    (wind_pop),
      .m_data     ({wind_conn, wind_gen, wind_index}),
      .count      (wind_count),
      .almost_full()
  );

  // UNPARK CREDIT
  // A shared entry freed lets the ring at the head of the park queue go, and
  // an own entry freed lets its own ring go. The credit never exceeds the
  // rings stopped when it was earned, counting refusals still on their way
  // to the park queue, so a ring is read again only for an entry freed
  // after it stopped. An unpark that finds its ring already going gives the
  // credit back to the rings behind it.
  reg  [STOP_W-1:0] stopped_reg;
  wire [STOP_W-1:0] stopped_next;
  wire [STOP_W-1:0] credit_sum;
  wire              wind_lost;
  wire              credit_back;

  assign wind_lost = op_valid_reg && op_code_reg == OP_WIND && !park_push;
  assign credit_back = op_valid_reg && op_code_reg == OP_UNPARK && op_queued_reg && !word[R_PARKED];
  assign stopped_next = stopped_reg + {{(STOP_W - 1) {1'b0}}, wind_push} -
      {{(STOP_W - 1) {1'b0}}, wind_lost} - {{(STOP_W - 1) {1'b0}}, park_pop};
  assign credit_sum = unpark_credit_reg + {{(STOP_W - 1) {1'b0}}, freed && !freed_own} +
      {{(STOP_W - 1) {1'b0}}, credit_back} - {{(STOP_W - 1) {1'b0}}, park_pop};

  always @(posedge clk) begin
    if (rst) begin
      stopped_reg       <= {STOP_W{1'b0}};
      unpark_credit_reg <= {STOP_W{1'b0}};
    end else begin
      stopped_reg       <= stopped_next;
      unpark_credit_reg <= (credit_sum < stopped_next) ? credit_sum : stopped_next;
    end
  end

  // Own entries freed, one entry per connection
  wire own_ready;

  vtr_wq_wake #(
      .CONN_COUNT(CONN_COUNT)
  ) u_own_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(freed && freed_own),
      .s_ready(own_ready),
      .s_conn (freed_conn),
      .s_cause(`VTR_WAKE_DOORBELL),
      .m_valid(own_valid),
      .m_ready(own_pop),
      .m_conn (own_conn),
      .m_cause()
  );

  // RETIRE
  // A cookie is freed a few cycles after its last descriptor leaves, when
  // the cache has answered every insert of it, so a late refusal is never
  // taken for a read that reuses the cookie.
  reg  [RETIRE_DELAY-1:0] retire_valid_reg;
  reg  [    COOKIE_W-1:0] retire_tag_reg   [0:RETIRE_DELAY-1];
  wire                    retire_push;
  wire [    COOKIE_W-1:0] retire_push_tag;

  assign retire_push = head_drop || (offer_exit && offer_last_reg);
  assign retire_push_tag = head_drop ? order_head : offer_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      retire_valid_reg <= {RETIRE_DELAY{1'b0}};
    end else begin
      retire_valid_reg <= {retire_valid_reg[RETIRE_DELAY-2:0], retire_push};
    end
    retire_tag_reg[0] <= retire_push_tag;
    for (k = 1; k < RETIRE_DELAY; k = k + 1) begin
      retire_tag_reg[k] <= retire_tag_reg[k-1];
    end
  end

  // ==========================================================================
  // COOKIE TABLE
  // ==========================================================================

  reg [COOKIES-1:0] mark_fail_set;
  reg [COOKIES-1:0] mark_flush_set;

  always @* begin
    mark_fail_set  = {COOKIES{1'b0}};
    mark_flush_set = {COOKIES{1'b0}};
    if (mark_fail) begin
      mark_fail_set = mark_fail_set | cookies_of(op_conn_reg);
    end
    if (mark_flush) begin
      mark_flush_set = cookies_of(op_conn_reg);
    end
    if (result_wind) begin
      mark_fail_set = mark_fail_set | cookies_of(s_result_conn);
    end
    if (head_wind) begin
      mark_fail_set = mark_fail_set | cookies_of(ck_conn_reg[order_head]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ck_busy_reg  <= {COOKIES{1'b0}};
      ck_fail_reg  <= {COOKIES{1'b0}};
      ck_flush_reg <= {COOKIES{1'b0}};
      ck_error_reg <= {COOKIES{1'b0}};
      ck_in_reg    <= {COOKIES{1'b0}};
    end else begin
      ck_fail_reg  <= ck_fail_reg | mark_fail_set;
      ck_flush_reg <= ck_flush_reg | mark_flush_set;
      if (retire_valid_reg[RETIRE_DELAY-1]) begin
        ck_busy_reg[retire_tag_reg[RETIRE_DELAY-1]] <= 1'b0;
      end
      if (beat_take) begin
        ck_beats_reg[s_r_cookie] <= ck_beats_reg[s_r_cookie] + 1'b1;
        if (s_r_last) begin
          ck_in_reg[s_r_cookie] <= 1'b1;
        end
        if (s_r_error) begin
          ck_error_reg[s_r_cookie] <= 1'b1;
          ck_bad_reg[s_r_cookie][ck_beats_reg[s_r_cookie]] <= 1'b1;
        end
      end
      if (issue) begin
        ck_busy_reg[ck_free_index]  <= 1'b1;
        ck_fail_reg[ck_free_index]  <= 1'b0;
        ck_flush_reg[ck_free_index] <= ring_error;
        ck_error_reg[ck_free_index] <= 1'b0;
        ck_in_reg[ck_free_index]    <= 1'b0;
        ck_beats_reg[ck_free_index] <= 2'd0;
        ck_bad_reg[ck_free_index]   <= 4'd0;
      end
    end
    if (issue) begin
      ck_conn_reg[ck_free_index]  <= op_conn_reg;
      ck_gen_reg[ck_free_index]   <= word[R_GEN+:`VTR_GEN_W];
      ck_cq_reg[ck_free_index]    <= word[R_CQ+:`VTR_CQ_W];
      ck_start_reg[ck_free_index] <= ring_fetch;
      ck_count_reg[ck_free_index] <= count;
    end
  end

  // DESTROY
  // The destroy completes once every read of its connection that was in
  // flight when the ring was closed has been freed.
  reg [COOKIES-1:0] destroy_snap_reg;

  always @(posedge clk) begin
    if (rst) begin
      destroy_snap_reg <= {COOKIES{1'b0}};
    end else if (op_valid_reg && op_code_reg == OP_DESTROY) begin
      destroy_snap_reg <= cookies_of(op_conn_reg);
    end else begin
      destroy_snap_reg <= destroy_snap_reg & ck_busy_reg;
    end
  end

  assign m_destroy_busy = (destroy_snap_reg != {COOKIES{1'b0}}) ||
      (op_valid_reg && op_code_reg == OP_DESTROY) ||
      (s_ring_valid && s_ring_code == RING_DESTROY);

endmodule
