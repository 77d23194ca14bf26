// Done-index query, served from the queue state in cycles the engine leaves its port free.
`include "vtr_defs.vh"

module vtr_wq_query #(
    parameter CONN_W = 12,
    parameter SEQ_W  = `VTR_MSG_SEQ_W
) (
    input wire clk,
    input wire rst,
    input wire init_done,

    // Request and answer
    input  wire              s_query_valid,
    output wire              s_query_ready,
    input  wire [CONN_W-1:0] s_query_conn,
    output reg               m_query_valid,
    input  wire              m_query_ready,
    output reg  [ SEQ_W-1:0] m_query_sq_done,
    output reg  [ SEQ_W-1:0] m_query_rq_done,

    // Queue state port, shared with the engine, and the receive done index
    // read beside it
    input  wire              engine_port,  // the engine drives the port this cycle
    output wire              ram_read,
    output wire [CONN_W-1:0] ram_conn,
    input  wire [ SEQ_W-1:0] ram_sq_done,
    input  wire [ SEQ_W-1:0] ram_rq_done,

    // Engine working copy
    input wire              engine_load,    // the engine takes its read data this cycle
    input wire              engine_idle,
    input wire [CONN_W-1:0] engine_conn,
    input wire [ SEQ_W-1:0] engine_sq_done
);

  reg              pending_reg;
  reg              sample_reg;
  reg [CONN_W-1:0] conn_reg;
  reg              hold_reg;

  assign s_query_ready = init_done && !pending_reg && !sample_reg && !m_query_valid;
  assign ram_read = pending_reg && !engine_port;
  assign ram_conn = conn_reg;

  // ENGINE HOLD
  // The engine keeps a connection's state in registers from its read to its
  // write, and the write reaches the RAM in the cycle after S_QWR, when the
  // engine is already idle. The hold therefore ends one cycle into idle, so a
  // read made just before the write lands still takes the working copy. The
  // receive done index belongs to the receive side, which writes it in the
  // cycle of the completion, so it is always taken from its RAM.
  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= 1'b0;
    end else if (engine_load) begin
      hold_reg <= 1'b1;
    end else if (engine_idle) begin
      hold_reg <= 1'b0;
    end
  end

  wire forward = hold_reg && (engine_conn == conn_reg);

  // REQUEST
  always @(posedge clk) begin
    if (rst) begin
      pending_reg   <= 1'b0;
      sample_reg    <= 1'b0;
      m_query_valid <= 1'b0;
    end else begin
      if (s_query_valid && s_query_ready) begin
        pending_reg <= 1'b1;
        conn_reg    <= s_query_conn;
      end
      if (ram_read) begin
        pending_reg <= 1'b0;
      end
      sample_reg <= ram_read;

      // ANSWER
      if (sample_reg) begin
        m_query_valid   <= 1'b1;
        m_query_sq_done <= forward ? engine_sq_done : ram_sq_done;
        m_query_rq_done <= ram_rq_done;
      end else if (m_query_ready) begin
        m_query_valid <= 1'b0;
      end
    end
  end

endmodule
