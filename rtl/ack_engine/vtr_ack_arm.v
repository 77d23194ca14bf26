// Timer command queue of the ACK engine sender side.
module vtr_ack_arm #(
    parameter CONN_W = 12,
    parameter DEPTH  = 4,             // power of two
    parameter AW     = $clog2(DEPTH)  // derived
) (
    input wire clk,
    input wire rst,

    // the caller keeps room, so a push is never refused
    input wire              s_push,
    input wire [CONN_W-1:0] s_conn,
    input wire              s_cancel,
    input wire              s_reset_backoff,
    input wire              s_yield,          // cancel gives way to a later builder arm

    // the builder's own arm, in the cycle the timer's merge takes it
    input wire              builder_arm,
    input wire [CONN_W-1:0] builder_conn,

    output wire              m_valid,
    input  wire              m_ready,
    output wire [CONN_W-1:0] m_conn,
    output wire              m_cancel,
    output wire              m_reset_backoff,

    output reg [AW:0] count_reg
);

  reg [CONN_W-1:0] conn_reg[0:DEPTH-1];
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] cancel_reg;
  reg [DEPTH-1:0] backoff_reg;
  reg [DEPTH-1:0] yield_reg;
  reg [AW-1:0] head_reg;
  reg [AW-1:0] tail_reg;
  wire pop;
  wire [DEPTH-1:0] superseded;  // a yielding cancel met a builder arm of its connection

  // STALE CANCELS
  // The builder arms only a connection with nothing outstanding, after its
  // own lock, so its arm is newer than every cancel already queued here for
  // that connection. Such a cancel becomes a restart with backoff reset,
  // which keeps the RTO reset of the advance and leaves the timer running.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_match
      assign superseded[entry] = builder_arm && valid_reg[entry] && cancel_reg[entry] &&
          yield_reg[entry] && conn_reg[entry] == builder_conn;
    end
  endgenerate

  assign m_valid = valid_reg[head_reg];
  assign m_conn = conn_reg[head_reg];
  assign m_cancel = cancel_reg[head_reg];
  assign m_reset_backoff = backoff_reg[head_reg];
  assign pop = m_valid && m_ready;

  always @(posedge clk) begin
    if (s_push) begin
      conn_reg[tail_reg] <= s_conn;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= {DEPTH{1'b0}};
      cancel_reg  <= {DEPTH{1'b0}};
      backoff_reg <= {DEPTH{1'b0}};
      yield_reg   <= {DEPTH{1'b0}};
      head_reg    <= {AW{1'b0}};
      tail_reg    <= {AW{1'b0}};
      count_reg   <= {(AW + 1) {1'b0}};
    end else begin
      cancel_reg <= cancel_reg & ~superseded;
      if (pop) begin
        valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
      if (s_push) begin
        valid_reg[tail_reg] <= 1'b1;
        cancel_reg[tail_reg] <= s_cancel;
        backoff_reg[tail_reg] <= s_reset_backoff;
        yield_reg[tail_reg] <= s_yield;
        tail_reg <= tail_reg + 1'b1;
      end
      count_reg <= count_reg + {{AW{1'b0}}, s_push} - {{AW{1'b0}}, pop};
    end
  end

endmodule
