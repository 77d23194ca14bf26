// Doorbell capture of the work-queue fetch, taken in one cycle and acted on later.
`include "vtr_defs.vh"

module vtr_wq_doorbell #(
    parameter CONN_COUNT = 4096,
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,

    // Doorbells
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

    // Pending doorbells of a connection being created are dropped
    input  wire              drop_valid,
    input  wire [CONN_W-1:0] drop_conn,
    output wire              drop_send,
    output wire              drop_recv
);

  // A later doorbell on a ring replaces one that has not been acted on, as
  // the specification allows, so each connection waits at most once. A
  // doorbell for the connection being popped goes with the pop.
  reg  [CONN_COUNT-1:0] send_pending_reg;
  reg  [CONN_COUNT-1:0] recv_pending_reg;
  reg  [CONN_COUNT-1:0] queued_reg;
  wire                  capture;
  wire                  pop;
  wire                  collide;
  wire                  push;
  wire                  fifo_ready;

  assign s_db_ready = fifo_ready || queued_reg[s_db_conn];
  assign capture = s_db_valid && s_db_ready;
  assign pop = m_valid && m_ready;
  assign collide = capture && pop && (s_db_conn == m_conn);
  assign push = capture && !queued_reg[s_db_conn];

  assign m_send = send_pending_reg[m_conn] || (collide && !s_db_recv);
  assign m_recv = recv_pending_reg[m_conn] || (collide && s_db_recv);
  assign drop_send = send_pending_reg[drop_conn];
  assign drop_recv = recv_pending_reg[drop_conn];

  // A capture in the cycle of a drop of its connection wins.
  always @(posedge clk) begin
    if (rst) begin
      send_pending_reg <= {CONN_COUNT{1'b0}};
      recv_pending_reg <= {CONN_COUNT{1'b0}};
      queued_reg       <= {CONN_COUNT{1'b0}};
    end else begin
      if (pop) begin
        send_pending_reg[m_conn] <= 1'b0;
        recv_pending_reg[m_conn] <= 1'b0;
        queued_reg[m_conn]       <= 1'b0;
      end
      if (drop_valid) begin
        send_pending_reg[drop_conn] <= 1'b0;
        recv_pending_reg[drop_conn] <= 1'b0;
      end
      if (capture && !collide) begin
        if (s_db_recv) begin
          recv_pending_reg[s_db_conn] <= 1'b1;
        end else begin
          send_pending_reg[s_db_conn] <= 1'b1;
        end
      end
      if (push) begin
        queued_reg[s_db_conn] <= 1'b1;
      end
    end
  end

  // PRODUCER INDICES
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
      .we   (capture && s_db_recv),
      .waddr(s_db_conn),
      .wdata(s_db_index),
      .re   (pop),
      .raddr(m_conn),
      .rdata(recv_ram_index)
  );

  // CONNECTION QUEUE
  vtr_fifo #(
      .WIDTH  (CONN_W),
      .DEPTH  (CONN_COUNT),
      .STORAGE("RAM")
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (push),
      .s_ready    (fifo_ready),
      .s_data     (s_db_conn),
      .m_valid    (m_valid),
      .m_ready    (m_ready),
      .m_data     (m_conn),
      .count      (),
      .almost_full()
  );

endmodule
