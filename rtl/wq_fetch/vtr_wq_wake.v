// Wake-up queue of the work-queue fetch, at most one entry per connection, with its flags in a RAM.
`include "vtr_defs.vh"

module vtr_wq_wake #(
    parameter CONN_COUNT = 4096,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    // Taken in every cycle outside reset
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [     CONN_W-1:0] s_conn,
    input  wire [`VTR_WAKE_W-1:0] s_cause,

    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [     CONN_W-1:0] m_conn,
    output wire [`VTR_WAKE_W-1:0] m_cause
);

  // A wake-up for a connection that already waits is merged into its entry,
  // also when the entry leaves in the same cycle, because the lookup that
  // follows is served after the operation that woke it. The pacer acts on
  // the connection, not on the cause, so the queue holds at most CONN_COUNT
  // entries and never refuses. Each RAM row holds the queued flags of
  // ROW_CONNS connections.
  localparam SLOT_W = (CONN_W < 5) ? CONN_W : 5;
  localparam ROW_CONNS = 1 << SLOT_W;
  localparam ROWS = (CONN_COUNT + ROW_CONNS - 1) / ROW_CONNS;
  localparam ROW_W = (CONN_W > SLOT_W) ? CONN_W - SLOT_W : 1;

  // At full size the flags are exactly 4,096 bits, which the RAM wrapper
  // would keep in flops, so the macro is named.
  localparam [8*24-1:0] FLAG_MACRO = (ROWS * ROW_CONNS >= 4096) ? "fakeram7_128x64" : "AUTO";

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

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================

  // The queue head is taken into the output register ahead of the pop, and
  // its flag is cleared in the RAM by that take. A wake-up for the
  // connection in the register is merged there.
  reg                    out_full_reg;
  reg                    out_loading_reg;
  reg  [     CONN_W-1:0] out_conn_reg;
  reg  [`VTR_WAKE_W-1:0] out_cause_reg;
  wire                   capture;
  wire                   pop;
  wire                   out_hit;

  assign s_ready = !rst;
  assign capture = s_valid && !rst;
  assign pop = out_full_reg && m_ready;
  assign out_hit = (out_full_reg || out_loading_reg) && (s_conn == out_conn_reg);

  assign m_valid = out_full_reg;
  assign m_conn = out_conn_reg;
  assign m_cause = out_cause_reg;

  // ==========================================================================
  // OPERATION CHOICE
  // ==========================================================================

  // One read-modify-write a cycle. A wake-up never waits, and a take uses
  // the cycles that wake-ups leave.
  wire                          queue_valid;
  wire [CONN_W+`VTR_WAKE_W-1:0] queue_data;
  wire [            CONN_W-1:0] queue_conn;
  wire                          capture_op;
  wire                          take_op;
  wire [            CONN_W-1:0] op_conn;
  wire [             ROW_W-1:0] op_row;

  reg                           update_valid_reg;
  reg                           update_capture_reg;
  reg  [            CONN_W-1:0] update_conn_reg;
  reg  [       `VTR_WAKE_W-1:0] update_cause_reg;
  wire [             ROW_W-1:0] update_row;
  wire [            SLOT_W-1:0] update_slot;

  assign queue_conn = queue_data[CONN_W+`VTR_WAKE_W-1:`VTR_WAKE_W];
  assign update_row = row_of(update_conn_reg);
  assign update_slot = update_conn_reg[SLOT_W-1:0];

  assign capture_op = capture && !out_hit;
  assign take_op = !capture_op && queue_valid && !out_loading_reg && (!out_full_reg || pop);
  assign op_conn = capture_op ? s_conn : queue_conn;
  assign op_row = row_of(op_conn);

  always @(posedge clk) begin
    if (rst) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= capture_op || take_op;
    end
    update_capture_reg <= capture_op;
    update_conn_reg    <= op_conn;
    update_cause_reg   <= s_cause;
  end

  // ==========================================================================
  // UPDATE STAGE
  // ==========================================================================

  // The RAM returns the old row when a row is read in the cycle it is
  // written, so the row written last is forwarded. Rows not written since
  // reset read as zero, which keeps the RAM out of the reset.
  reg  [     ROWS-1:0] row_valid_reg;
  reg                  last_valid_reg;
  reg  [    ROW_W-1:0] last_row_reg;
  reg  [ROW_CONNS-1:0] last_word_reg;
  wire [ROW_CONNS-1:0] ram_rdata;
  reg  [ROW_CONNS-1:0] old_word;
  reg  [ROW_CONNS-1:0] new_word;
  reg                  push;

  always @* begin
    if (!row_valid_reg[update_row]) begin
      old_word = {ROW_CONNS{1'b0}};
    end else if (last_valid_reg && (last_row_reg == update_row)) begin
      old_word = last_word_reg;
    end else begin
      old_word = ram_rdata;
    end
    new_word = old_word;
    new_word[update_slot] = update_capture_reg;
    push = update_valid_reg && update_capture_reg && !old_word[update_slot];
  end

  always @(posedge clk) begin
    if (rst) begin
      row_valid_reg  <= {ROWS{1'b0}};
      last_valid_reg <= 1'b0;
    end else begin
      if (update_valid_reg) begin
        row_valid_reg[update_row] <= 1'b1;
      end
      last_valid_reg <= update_valid_reg;
    end
    last_row_reg  <= update_row;
    last_word_reg <= new_word;
  end

  vtr_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_CONNS),
      .MACRO(FLAG_MACRO)
  ) u_flags (
      .clk  (clk),
      .rst  (rst),
      .we   (update_valid_reg),
      .waddr(update_row),
      .wdata(new_word),
      .re   (capture_op || take_op),
      .raddr(op_row),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // OUTPUT REGISTER UPDATE
  // ==========================================================================

  always @(posedge clk) begin
    if (rst) begin
      out_full_reg    <= 1'b0;
      out_loading_reg <= 1'b0;
    end else begin
      out_full_reg    <= (out_full_reg && !pop) || out_loading_reg;
      out_loading_reg <= take_op;
    end
    if (take_op) begin
      out_conn_reg  <= queue_conn;
      out_cause_reg <= queue_data[`VTR_WAKE_W-1:0];
    end
  end

  // ==========================================================================
  // CONNECTION QUEUE
  // ==========================================================================

  wire queue_space;

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_WAKE_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push),
      .s_ready    (queue_space),
      .s_data     ({update_conn_reg, update_cause_reg}),
      .m_valid    (queue_valid),
      .m_ready    (take_op),
      .m_data     (queue_data),
      .count      (),
      .almost_full()
  );

endmodule
