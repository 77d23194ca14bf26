// Doorbell capture of the work-queue fetch, with its per-connection flags in a RAM.
`include "vtr_defs.vh"

module vtr_wq_doorbell #(
    parameter CONN_COUNT = 4096,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    // Doorbells, taken in every cycle outside reset
    input  wire              s_db_valid,
    output wire              s_db_ready,
    input  wire              s_db_recv,
    input  wire [CONN_W-1:0] s_db_conn,
    input  wire [      15:0] s_db_index,

    // Connections with a doorbell to act on; the indices follow one cycle
    // after the pop and hold until the next pop
    output wire              m_valid,
    input  wire              m_ready,
    output wire [CONN_W-1:0] m_conn,
    output wire              m_send,
    output wire              m_recv,
    output wire [      15:0] m_send_index,
    output wire [      15:0] m_recv_index,

    // Pending doorbells of a connection being created are dropped; drop_conn
    // holds its value in the cycle before drop_valid
    input  wire              drop_valid,
    input  wire [CONN_W-1:0] drop_conn,
    output reg               drop_send,
    output reg               drop_recv
);

  // Each RAM row holds the send, receive and queued flags of ROW_CONNS
  // connections. A later doorbell on a ring replaces one that has not been
  // acted on, as the specification allows, so each connection waits at most
  // once in the queue.
  localparam SLOT_W = (CONN_W < 4) ? CONN_W : 4;
  localparam ROW_CONNS = 1 << SLOT_W;
  localparam FLAG_W = 3;
  localparam FLAG_SEND = 0;
  localparam FLAG_RECV = 1;
  localparam FLAG_QUEUED = 2;
  localparam WORD_W = ROW_CONNS * FLAG_W;
  localparam ROWS = (CONN_COUNT + ROW_CONNS - 1) / ROW_CONNS;
  localparam ROW_W = (CONN_W > SLOT_W) ? CONN_W - SLOT_W : 1;

  function [ROW_W-1:0] row_of;
    input [CONN_W-1:0] conn;
    integer i;
    begin
      row_of = {ROW_W{1'b0}};
      for (i = SLOT_W; i < CONN_W; i = i + 1) begin
        row_of[i-SLOT_W] = conn[i];
      end
    end
  endfunction

  localparam [1:0] OP_CAPTURE = 2'd0;
  localparam [1:0] OP_TAKE = 2'd1;
  localparam [1:0] OP_DROP = 2'd2;

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================

  // The queue head is taken into the output register ahead of the pop, and
  // its flags are cleared in the RAM by that take. Doorbells for the
  // connection in the register are merged into it and never reach the RAM.
  reg               out_full_reg;
  reg               out_loading_reg;
  reg  [CONN_W-1:0] out_conn_reg;
  reg               out_send_reg;
  reg               out_recv_reg;
  wire              capture;
  wire              pop;
  wire              out_hit;
  wire              collide;

  assign s_db_ready = !rst;
  assign capture = s_db_valid && !rst;
  assign pop = out_full_reg && m_ready;
  assign out_hit = (out_full_reg || out_loading_reg) && (s_db_conn == out_conn_reg);
  assign collide = capture && pop && (s_db_conn == out_conn_reg);

  // A doorbell for the connection being popped goes with the pop.
  assign m_valid = out_full_reg;
  assign m_conn = out_conn_reg;
  assign m_send = out_send_reg || (collide && !s_db_recv);
  assign m_recv = out_recv_reg || (collide && s_db_recv);

  // ==========================================================================
  // OPERATION CHOICE
  // ==========================================================================

  // One read-modify-write a cycle. A capture never waits. A held drop and
  // then a take use the cycles that captures leave.
  reg               hold_valid_reg;
  reg  [ ROW_W-1:0] hold_row_reg;
  reg  [WORD_W-1:0] hold_mask_reg;
  reg               hold_retire;
  wire              queue_valid;
  wire [CONN_W-1:0] queue_conn;
  wire              capture_op;
  wire              drop_op;
  wire              take_op;
  reg  [CONN_W-1:0] op_conn;
  reg  [ ROW_W-1:0] op_row;

  reg               update_valid_reg;
  reg  [       1:0] update_op_reg;
  reg  [CONN_W-1:0] update_conn_reg;
  reg  [ ROW_W-1:0] update_row_reg;
  reg               update_recv_reg;
  wire [SLOT_W-1:0] update_slot;

  assign update_slot = update_conn_reg[SLOT_W-1:0];

  assign capture_op = capture && !out_hit;
  assign drop_op = !capture_op && hold_valid_reg && !hold_retire;
  assign take_op = !capture_op && !drop_op && queue_valid && !out_loading_reg &&
      (!out_full_reg || pop);

  always @* begin
    op_conn = capture_op ? s_db_conn : queue_conn;
    op_row  = drop_op ? hold_row_reg : row_of(op_conn);
  end

  always @(posedge clk) begin
    if (rst) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= capture_op || drop_op || take_op;
    end
    update_op_reg   <= capture_op ? OP_CAPTURE : (drop_op ? OP_DROP : OP_TAKE);
    update_conn_reg <= op_conn;
    update_row_reg  <= op_row;
    update_recv_reg <= s_db_recv;
  end

  // ==========================================================================
  // UPDATE STAGE
  // ==========================================================================

  // The RAM returns the old row when a row is read in the cycle it is
  // written, so the row written last is forwarded. Rows not written since
  // reset read as zero, which keeps the RAM out of the reset.
  reg  [  ROWS-1:0] row_valid_reg;
  reg               last_valid_reg;
  reg  [ ROW_W-1:0] last_row_reg;
  reg  [WORD_W-1:0] last_word_reg;
  wire [WORD_W-1:0] ram_rdata;
  reg  [WORD_W-1:0] old_word;
  reg  [WORD_W-1:0] new_word;
  reg  [FLAG_W-1:0] update_flags;
  reg               push;

  always @* begin
    if (!row_valid_reg[update_row_reg]) begin
      old_word = {WORD_W{1'b0}};
    end else if (last_valid_reg && (last_row_reg == update_row_reg)) begin
      old_word = last_word_reg;
    end else begin
      old_word = ram_rdata;
    end

    // A held drop is applied by any operation on its row, ahead of it.
    hold_retire = update_valid_reg && hold_valid_reg && (hold_row_reg == update_row_reg);
    new_word = old_word;
    if (hold_retire) begin
      new_word = new_word & ~hold_mask_reg;
    end
    update_flags = new_word[update_slot*FLAG_W+:FLAG_W];

    push = 1'b0;
    case (update_op_reg)
      OP_CAPTURE: begin
        push = update_valid_reg && !update_flags[FLAG_QUEUED];
        new_word[update_slot*FLAG_W+FLAG_QUEUED] = 1'b1;
        new_word[update_slot*FLAG_W+(update_recv_reg?FLAG_RECV : FLAG_SEND)] = 1'b1;
      end
      OP_TAKE: begin
        new_word[update_slot*FLAG_W+:FLAG_W] = {FLAG_W{1'b0}};
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      row_valid_reg  <= {ROWS{1'b0}};
      last_valid_reg <= 1'b0;
    end else begin
      if (update_valid_reg) begin
        row_valid_reg[update_row_reg] <= 1'b1;
      end
      last_valid_reg <= update_valid_reg;
    end
    last_row_reg  <= update_row_reg;
    last_word_reg <= new_word;
  end

  // ==========================================================================
  // OUTPUT REGISTER UPDATE
  // ==========================================================================

  wire drop_out_hit;
  reg  out_full_next;
  reg  out_loading_next;
  reg  out_send_next;
  reg  out_recv_next;

  assign drop_out_hit = (out_full_reg || out_loading_reg) && (drop_conn == out_conn_reg);

  // A capture in the cycle of a drop of its connection wins.
  always @* begin
    out_full_next    = out_full_reg && !pop;
    out_loading_next = 1'b0;
    out_send_next    = out_send_reg;
    out_recv_next    = out_recv_reg;
    if (out_loading_reg) begin
      out_full_next = 1'b1;
      out_send_next = out_send_reg || update_flags[FLAG_SEND];
      out_recv_next = out_recv_reg || update_flags[FLAG_RECV];
    end
    if (drop_valid && drop_out_hit) begin
      out_send_next = 1'b0;
      out_recv_next = 1'b0;
    end
    if (capture && out_hit && !collide) begin
      if (s_db_recv) begin
        out_recv_next = 1'b1;
      end else begin
        out_send_next = 1'b1;
      end
    end
    if (take_op) begin
      out_loading_next = 1'b1;
      out_send_next    = 1'b0;
      out_recv_next    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_full_reg    <= 1'b0;
      out_loading_reg <= 1'b0;
      out_send_reg    <= 1'b0;
      out_recv_reg    <= 1'b0;
    end else begin
      out_full_reg    <= out_full_next;
      out_loading_reg <= out_loading_next;
      out_send_reg    <= out_send_next;
      out_recv_reg    <= out_recv_next;
    end
    if (take_op) begin
      out_conn_reg <= queue_conn;
    end
  end

  // ==========================================================================
  // DROP
  // ==========================================================================

  // The drop answers in its own cycle from a copy of the flag RAM that is
  // read at drop_conn in every cycle. Its clear is held until a cycle that
  // no capture uses, or until an operation on its row carries it.
  wire [WORD_W-1:0] peek_rdata;
  wire [ ROW_W-1:0] drop_row;
  wire [SLOT_W-1:0] drop_slot;
  reg  [WORD_W-1:0] peek_word;
  reg  [WORD_W-1:0] drop_mask;

  assign drop_row  = row_of(drop_conn);
  assign drop_slot = drop_conn[SLOT_W-1:0];

  // The update stage's word already carries a held drop of its row.
  always @* begin
    if (!row_valid_reg[drop_row]) begin
      peek_word = {WORD_W{1'b0}};
    end else if (last_valid_reg && (last_row_reg == drop_row)) begin
      peek_word = last_word_reg;
    end else begin
      peek_word = peek_rdata;
    end
    if (hold_valid_reg && (hold_row_reg == drop_row)) begin
      peek_word = peek_word & ~hold_mask_reg;
    end
    if (update_valid_reg && (update_row_reg == drop_row)) begin
      peek_word = new_word;
    end

    drop_mask = {WORD_W{1'b0}};
    drop_mask[drop_slot*FLAG_W+FLAG_SEND] = 1'b1;
    drop_mask[drop_slot*FLAG_W+FLAG_RECV] = 1'b1;

    if (drop_out_hit) begin
      drop_send = out_send_reg || (out_loading_reg && update_flags[FLAG_SEND]);
      drop_recv = out_recv_reg || (out_loading_reg && update_flags[FLAG_RECV]);
    end else begin
      drop_send = peek_word[drop_slot*FLAG_W+FLAG_SEND];
      drop_recv = peek_word[drop_slot*FLAG_W+FLAG_RECV];
    end
  end

  // The engine drops at most once per command, so a second drop never finds
  // a held one of another row (the bound checker asserts it).
  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else if (drop_valid && !drop_out_hit) begin
      hold_valid_reg <= 1'b1;
    end else if (hold_retire) begin
      hold_valid_reg <= 1'b0;
    end
    if (drop_valid && !drop_out_hit) begin
      hold_row_reg <= drop_row;
      if (hold_valid_reg && !hold_retire) begin
        hold_mask_reg <= hold_mask_reg | drop_mask;
      end else begin
        hold_mask_reg <= drop_mask;
      end
    end
  end

  // ==========================================================================
  // FLAG RAMS
  // ==========================================================================

  vtr_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_flags (
      .clk  (clk),
      .rst  (rst),
      .we   (update_valid_reg),
      .waddr(update_row_reg),
      .wdata(new_word),
      .re   (capture_op || drop_op || take_op),
      .raddr(op_row),
      .rdata(ram_rdata)
  );

  vtr_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_peek (
      .clk  (clk),
      .rst  (rst),
      .we   (update_valid_reg),
      .waddr(update_row_reg),
      .wdata(new_word),
      .re   (1'b1),
      .raddr(drop_row),
      .rdata(peek_rdata)
  );

  // ==========================================================================
  // PRODUCER INDICES
  // ==========================================================================

  // A RAM need not return defined data when one address is read and written
  // in one cycle, so the captured index is forwarded instead.
  reg         send_bypass_reg;
  reg         recv_bypass_reg;
  reg  [15:0] bypass_index_reg;
  wire [15:0] send_ram_index;
  wire [15:0] recv_ram_index;

  assign m_send_index = send_bypass_reg ? bypass_index_reg : send_ram_index;
  assign m_recv_index = recv_bypass_reg ? bypass_index_reg : recv_ram_index;

  always @(posedge clk) begin
    if (rst) begin
      send_bypass_reg <= 1'b0;
      recv_bypass_reg <= 1'b0;
    end else if (pop) begin
      send_bypass_reg <= collide && !s_db_recv;
      recv_bypass_reg <= collide && s_db_recv;
    end
    if (pop) begin
      bypass_index_reg <= s_db_index;
    end
  end

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(16)
  ) u_send_index (
      .clk  (clk),
      .rst  (rst),
      .we   (capture && !s_db_recv),
      .waddr(s_db_conn),
      .wdata(s_db_index),
      .re   (pop),
      .raddr(m_conn),
      .rdata(send_ram_index)
  );

  vtr_ram_1r1w #(
      .DEPTH(CONN_COUNT),
      .WIDTH(16)
  ) u_recv_index (
      .clk  (clk),
      .rst  (rst),
      .we   (capture && s_db_recv),
      .waddr(s_db_conn),
      .wdata(s_db_index),
      .re   (pop),
      .raddr(m_conn),
      .rdata(recv_ram_index)
  );

  // ==========================================================================
  // CONNECTION QUEUE
  // ==========================================================================

  // A connection is pushed only while its queued flag is clear, so the queue
  // never holds more than CONN_COUNT entries and never refuses.
  wire queue_space;

  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push),
      .s_ready    (queue_space),
      .s_data     (update_conn_reg),
      .m_valid    (queue_valid),
      .m_ready    (take_op),
      .m_data     (queue_conn),
      .count      (),
      .almost_full()
  );

endmodule
