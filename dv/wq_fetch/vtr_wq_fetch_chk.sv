// Bound assertions for the work-queue fetch.
`include "vtr_defs.vh"

module vtr_wq_fetch_chk #(
    parameter CONN_W       = 12,
    parameter COOKIES      = 8,
    parameter READ_COUNT_W = 11
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    // Inputs, for acceptance before init
    input logic              s_cmd_valid,
    input logic              s_cmd_ready,
    input logic [       1:0] s_cmd_op,
    input logic [CONN_W-1:0] s_cmd_conn,
    input logic              s_db_ready,
    input logic              s_sdesc_valid,
    input logic              s_sdesc_ready,
    input logic              s_rdesc_valid,
    input logic              s_rdesc_ready,
    input logic              s_rslot_valid,
    input logic              s_rslot_ready,
    input logic              s_rslot_expected,
    input logic              s_desc_r_ready,
    input logic              s_rdesc_consume_ready,
    input logic              s_rwork_activate_ready,
    input logic              s_sdesc_retire_ready,
    input logic              s_query_valid,
    input logic              s_query_ready,

    // Outputs
    input logic              m_desc_ar_valid,
    input logic              m_desc_ar_ready,
    input logic [      63:0] m_desc_ar_addr,
    input logic [       8:0] m_desc_ar_bytes,
    input logic [       7:0] m_desc_ar_cookie,
    input logic              m_wake_valid,
    input logic              m_wake_ready,
    input logic [CONN_W-1:0] m_wake_conn,
    input logic [       2:0] m_wake_cause,
    input logic              m_sdesc_valid,
    input logic              m_sdesc_ready,
    input logic              m_sdesc_hit,
    input logic              m_rdesc_valid,
    input logic              m_rdesc_ready,
    input logic              m_rdesc_hit,
    input logic              m_rslot_valid,
    input logic              m_rslot_ready,
    input logic              m_rslot_granted,
    input logic [       9:0] m_rslot_slot,
    input logic              m_cqe_valid,
    input logic              m_cqe_ready,
    input logic [CONN_W-1:0] m_cqe_conn,
    input logic [      15:0] m_cqe_ring_index,
    input logic              m_error_valid,
    input logic              m_error_ready,
    input logic [CONN_W-1:0] m_error_conn,
    input logic              m_cmd_done_valid,
    input logic              m_query_valid,
    input logic              m_query_ready,
    input logic [      15:0] m_query_sq_done,
    input logic [      15:0] m_query_rq_done,

    // Internals
    input logic                    fetch_push,
    input logic                    fetch_ready,
    input logic                    wake_push,
    input logic                    wake_space,
    input logic                    db_capture_ready,
    input logic                    park_push,
    input logic                    park_ready,
    input logic                    send_free_push,
    input logic                    send_free_ready,
    input logic                    send_free_pop,
    input logic                    send_free_valid,
    input logic                    read_free_push,
    input logic                    read_free_ready,
    input logic                    read_free_pop,
    input logic                    read_free_valid,
    input logic [READ_COUNT_W-1:0] read_free_count,
    input logic [     COOKIES-1:0] ck_busy_reg,
    input logic [      CONN_W-1:0] ck_conn_reg    [COOKIES],
    input logic [             5:0] state_reg,
    input logic                    qs_en,
    input logic                    query_read,
    input logic [            15:0] q_sq_done,
    input logic [            15:0] q_rq_done,
    input logic [            15:0] q_retire,
    input logic [            15:0] q_acked,
    input logic [            15:0] q_bind,
    input logic [            15:0] q_read_credit,
    input logic [            15:0] q_swept,
    input logic                    map_compare_read,
    input logic                    map_compare_held,
    input logic                    rt_stop_reg
);

  localparam [5:0] S_IDLE = 6'd0;
  localparam [5:0] S_QGET = 6'd2;
  localparam [5:0] S_QWR = 6'd3;
  localparam [5:0] S_RT_STREAM = 6'd23;
  localparam [5:0] S_RT_SWEEP = 6'd48;

  // HANDSHAKES
  vtr_handshake_chk #(
      .WIDTH(64 + 9 + 8)
  ) u_ar (
      .clk  (clk),
      .rst  (rst),
      .valid(m_desc_ar_valid),
      .ready(m_desc_ar_ready),
      .data ({m_desc_ar_addr, m_desc_ar_bytes, m_desc_ar_cookie})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + 3)
  ) u_wake (
      .clk  (clk),
      .rst  (rst),
      .valid(m_wake_valid),
      .ready(m_wake_ready),
      .data ({m_wake_conn, m_wake_cause})
  );

  vtr_handshake_chk #(
      .WIDTH(1)
  ) u_sdesc (
      .clk  (clk),
      .rst  (rst),
      .valid(m_sdesc_valid),
      .ready(m_sdesc_ready),
      .data (m_sdesc_hit)
  );

  vtr_handshake_chk #(
      .WIDTH(1)
  ) u_rdesc (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rdesc_valid),
      .ready(m_rdesc_ready),
      .data (m_rdesc_hit)
  );

  vtr_handshake_chk #(
      .WIDTH(11)
  ) u_rslot (
      .clk  (clk),
      .rst  (rst),
      .valid(m_rslot_valid),
      .ready(m_rslot_ready),
      .data ({m_rslot_granted, m_rslot_slot})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W + 16)
  ) u_cqe (
      .clk  (clk),
      .rst  (rst),
      .valid(m_cqe_valid),
      .ready(m_cqe_ready),
      .data ({m_cqe_conn, m_cqe_ring_index})
  );

  vtr_handshake_chk #(
      .WIDTH(CONN_W)
  ) u_error (
      .clk  (clk),
      .rst  (rst),
      .valid(m_error_valid),
      .ready(m_error_ready),
      .data (m_error_conn)
  );

  vtr_handshake_chk #(
      .WIDTH(32)
  ) u_query (
      .clk  (clk),
      .rst  (rst),
      .valid(m_query_valid),
      .ready(m_query_ready),
      .data ({m_query_sq_done, m_query_rq_done})
  );

  // NOTHING BEFORE INIT
  a_no_accept_in_init :
  assert property (@(posedge clk) disable iff (rst) !rst && !init_done |->
      !(s_cmd_ready || s_db_ready || s_sdesc_ready || s_rdesc_ready || s_rslot_ready ||
        s_desc_r_ready || s_rdesc_consume_ready || s_rwork_activate_ready ||
        s_sdesc_retire_ready || s_query_ready))
  else $error("%m: a transfer was accepted during the initialization sweep");

  // DESCRIPTOR READS
  a_read_size :
  assert property (@(posedge clk) disable iff (rst) !rst && m_desc_ar_valid |->
      m_desc_ar_bytes != 9'd0 && m_desc_ar_bytes <= 9'd256 && m_desc_ar_addr[4:0] == 5'd0)
  else $error("%m: descriptor read of %0d bytes at %h", m_desc_ar_bytes, m_desc_ar_addr);

  a_read_page :
  assert property (@(posedge clk) disable iff (rst) !rst && m_desc_ar_valid |->
      m_desc_ar_addr[63:12] == ((m_desc_ar_addr + {55'd0, m_desc_ar_bytes} - 64'd1) >> 12))
  else $error("%m: descriptor read crosses a 4 KiB boundary");

  a_cookie_free :
  assert property (@(posedge clk) disable iff (rst) !rst && m_desc_ar_valid &&
      !m_desc_ar_cookie[7] |-> ck_busy_reg[m_desc_ar_cookie[$clog2(
      COOKIES
  )-1:0]])
  else $error("%m: descriptor read cookie not marked busy");

  // QUEUES THAT NEVER FILL
  a_fetch_queue_room :
  assert property (@(posedge clk) disable iff (rst) !rst && fetch_push |-> fetch_ready)
  else $error("%m: fetch queue refused a connection");

  a_wake_queue_room :
  assert property (@(posedge clk) disable iff (rst) !rst && init_done && wake_push |-> wake_space)
  else $error("%m: wake-up queue refused a wake-up");

  a_park_queue_room :
  assert property (@(posedge clk) disable iff (rst) !rst && park_push |-> park_ready)
  else $error("%m: park queue refused a connection");

  // Doorbells never wait once the sweep is over, so the register port never
  // waits for the engine.
  a_doorbell_ready :
  assert property (@(posedge clk) disable iff (rst) !rst && init_done |-> db_capture_ready)
  else $error("%m: doorbell capture not ready");

  a_send_free_room :
  assert property (@(posedge clk) disable iff (rst) !rst && init_done && send_free_push |->
      send_free_ready)
  else $error("%m: send free list overflow");

  a_read_free_room :
  assert property (@(posedge clk) disable iff (rst) !rst && init_done && read_free_push |->
      read_free_ready)
  else $error("%m: read free list overflow");

  a_send_pop_valid :
  assert property (@(posedge clk) disable iff (rst) !rst && send_free_pop |-> send_free_valid)
  else $error("%m: send slot taken from an empty free list");

  a_read_pop_valid :
  assert property (@(posedge clk) disable iff (rst) !rst && read_free_pop |-> read_free_valid)
  else $error("%m: read slot taken from an empty free list");

  // RESPONDER SLOTS
  a_reserved_slot :
  assert property (@(posedge clk) disable iff (rst) !rst && read_free_pop |->
      (read_free_count > READ_COUNT_W'(1)) || s_rslot_expected)
  else $error("%m: the reserved responder slot went to a request off the expected PSN");

  // ONE ANSWER PER REQUEST
  // Send lookups are answered in order, several at a time.
  logic [3:0] sdesc_open;
  int         rdesc_open;  // receive lookups taken and not yet answered
  logic       rslot_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      sdesc_open <= 4'd0;
      rdesc_open <= 0;
      rslot_open <= 1'b0;
    end else begin
      sdesc_open <= sdesc_open + 4'(s_sdesc_valid && s_sdesc_ready) -
          4'(m_sdesc_valid && m_sdesc_ready);
      rdesc_open <= rdesc_open + ((s_rdesc_valid && s_rdesc_ready) ? 1 : 0) -
          ((m_rdesc_valid && m_rdesc_ready) ? 1 : 0);
      if (s_rslot_valid && s_rslot_ready) rslot_open <= 1'b1;
      else if (m_rslot_valid && m_rslot_ready) rslot_open <= 1'b0;
    end
  end

  a_sdesc_answer :
  assert property (@(posedge clk) disable iff (rst) !rst && m_sdesc_valid |-> sdesc_open != 0)
  else $error("%m: send lookup answer with no request");

  a_sdesc_bound :
  assert property (@(posedge clk) disable iff (rst) !rst |-> sdesc_open <= 4'd8)
  else $error("%m: more send lookups open than the answer queue holds");

  a_rdesc_answer :
  assert property (@(posedge clk) disable iff (rst) !rst && m_rdesc_valid |-> rdesc_open > 0)
  else $error("%m: receive lookup answer with no request");

  a_rdesc_depth :
  assert property (@(posedge clk) disable iff (rst) !rst |-> rdesc_open <= 4)
  else $error("%m: more than four receive lookups open");

  a_rslot_answer :
  assert property (@(posedge clk) disable iff (rst) !rst && m_rslot_valid |-> rslot_open)
  else $error("%m: slot answer with no request");

  // QUERY
  logic query_open;

  always_ff @(posedge clk) begin
    if (rst) begin
      query_open <= 1'b0;
    end else if (s_query_valid && s_query_ready) begin
      query_open <= 1'b1;
    end else if (m_query_valid && m_query_ready) begin
      query_open <= 1'b0;
    end
  end

  a_query_answer :
  assert property (@(posedge clk) disable iff (rst) !rst && m_query_valid |-> query_open)
  else $error("%m: query answer with no request");

  a_query_one :
  assert property (@(posedge clk) disable iff (rst) !rst && query_open |-> !s_query_ready)
  else $error("%m: second query taken before the answer");

  a_query_port :
  assert property (@(posedge clk) disable iff (rst) !rst && query_read |-> !qs_en && init_done)
  else $error("%m: the query read the queue state in a cycle the engine used it");

  a_query_progress :
  assert property (@(posedge clk) disable iff (rst) !rst && query_open && !m_query_valid |->
      ##[1:8] m_query_valid)
  else $error("%m: query not answered within 8 cycles");

  // The query forwards the engine's working copy until one cycle into idle,
  // which is right only if every operation that moved a done index writes
  // it back.
  logic       load_q;
  logic [5:0] state_q;
  logic [15:0] loaded_sq;
  logic [15:0] loaded_rq;

  always_ff @(posedge clk) begin
    if (rst) begin
      load_q  <= 1'b0;
      state_q <= S_IDLE;
    end else begin
      load_q  <= (state_reg == S_QGET) && !qs_en;
      state_q <= state_reg;
      if (load_q) begin
        loaded_sq <= q_sq_done;
        loaded_rq <= q_rq_done;
      end
    end
  end

  a_done_written_back :
  assert property (@(posedge clk) disable iff (rst) !rst && state_reg == S_IDLE &&
      state_q != S_IDLE && state_q != S_QWR && !load_q |->
      q_sq_done == loaded_sq && q_rq_done == loaded_rq)
  else $error("%m: an operation moved a done index and ended without writing it back");

  // RETIRE
  a_retire_within_limit :
  assert property (@(posedge clk) disable iff (rst) !rst && state_reg == S_RT_STREAM |->
      16'(q_acked - q_retire) <= 16'(q_bind - q_retire))
  else $error("%m: a message retired past the limit, or the limit passed the bound messages");

  a_read_needs_credit :
  assert property (@(posedge clk) disable iff (rst) !rst && map_compare_read |->
      q_read_credit != 16'd0)
  else $error("%m: a READ retired without credit");

  a_read_held_without_credit :
  assert property (@(posedge clk) disable iff (rst) !rst && map_compare_held |->
      q_read_credit == 16'd0 ##1 rt_stop_reg)
  else $error("%m: a READ was kept with credit left, or the stream went on past it");

  a_sweep_within_limit :
  assert property (@(posedge clk) disable iff (rst) !rst &&
      (state_reg == S_RT_STREAM || state_reg == S_RT_SWEEP) |->
      16'(q_swept - q_retire) <= 16'(q_acked - q_retire))
  else $error("%m: the read work sweep is outside the retired and acknowledged messages");

  // DESTROY
  // When a destroy completes, no descriptor read of the connection is left.
  logic [       1:0] cmd_op_q;
  logic [CONN_W-1:0] cmd_conn_q;
  logic              old_reads;

  always_ff @(posedge clk) begin
    if (s_cmd_valid && s_cmd_ready) begin
      cmd_op_q   <= s_cmd_op;
      cmd_conn_q <= s_cmd_conn;
    end
  end

  always_comb begin
    old_reads = 1'b0;
    for (int k = 0; k < COOKIES; k++) begin
      if (ck_busy_reg[k] && ck_conn_reg[k] == cmd_conn_q) old_reads = 1'b1;
    end
  end

  a_destroy_quiet :
  assert property (@(posedge clk) disable iff (rst) !rst && m_cmd_done_valid &&
      cmd_op_q == 2'd1 |-> !old_reads)
  else $error("%m: destroy completed with a descriptor read outstanding");

endmodule
