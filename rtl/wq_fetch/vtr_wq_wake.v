// Wake-up queue of the work-queue fetch, at most one entry per connection.
`include "vtr_defs.vh"

module vtr_wq_wake #(
    parameter CONN_COUNT = 4096,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    // Always taken once s_ready has risen after reset
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [     CONN_W-1:0] s_conn,
    input  wire [`VTR_WAKE_W-1:0] s_cause,

    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [     CONN_W-1:0] m_conn,
    output wire [`VTR_WAKE_W-1:0] m_cause
);

  // A wake-up for a connection that already waits in the queue is merged
  // into that entry, also when the entry leaves in the same cycle, because
  // the lookup that follows is served after the operation that woke it. The
  // pacer acts on the connection, not on the cause, so the queue holds at
  // most CONN_COUNT entries and never refuses.
  reg  [CONN_COUNT-1:0] queued_reg;
  wire                  pop;
  wire                  merge;
  wire                  push;
  wire                  fifo_ready;

  assign pop = m_valid && m_ready;
  assign merge = queued_reg[s_conn];
  assign push = s_valid && !merge;
  assign s_ready = fifo_ready || merge;

  always @(posedge clk) begin
    if (rst) begin
      queued_reg <= {CONN_COUNT{1'b0}};
    end else begin
      if (pop) begin
        queued_reg[m_conn] <= 1'b0;
      end
      if (push && fifo_ready) begin
        queued_reg[s_conn] <= 1'b1;
      end
    end
  end

  vtr_fifo #(
      .WIDTH  (CONN_W + `VTR_WAKE_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push),
      .s_ready    (fifo_ready),
      .s_data     ({s_conn, s_cause}),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     ({m_conn, m_cause}),
      .count      (),
      .almost_full()
  );

endmodule
