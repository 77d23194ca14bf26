// Write fence: admitted packets leave in admission order once their host writes have B responses.
`include "vtr_defs.vh"
`include "vtr_plc_defs.vh"

module vtr_plc_fence #(
    parameter CONN_W = 12,
    parameter DEPTH = 64,
    parameter FENCE_W = CONN_W + `VTR_GEN_W + 24 + 8 + 8 + 32 + 32 + 1 + 10 + 24 + 64 + 1 + 2,
    parameter COUNT_W = $clog2(DEPTH + 1),  // derived
    parameter RESPONSES = 2 * DEPTH  // B responses of a full fence, two bursts an entry
) (
    input wire clk,
    input wire rst,

    input  wire               s_entry_valid,
    output wire               s_entry_ready,
    input  wire [FENCE_W-1:0] s_entry_data,

    input  wire m_place_b_valid_in,
    output wire m_place_b_ready_out,
    input  wire m_place_b_error_in,

    output wire [COUNT_W-1:0] count,
    output wire               pop,

    // PLACED EVENTS
    output wire                     m_placed_valid,
    input  wire                     m_placed_ready,
    output wire [       CONN_W-1:0] m_placed_conn,
    output wire [   `VTR_GEN_W-1:0] m_placed_gen,
    output wire [   `VTR_PSN_W-1:0] m_placed_psn,
    output wire [   `VTR_OPC_W-1:0] m_placed_opcode,
    output wire [              7:0] m_placed_flags,
    output wire [`VTR_MSG_ID_W-1:0] m_placed_msg_id,
    output wire [   `VTR_LEN_W-1:0] m_placed_msg_len,
    output wire                     m_placed_ecn_ce,
    output wire [              9:0] m_placed_rslot,
    output wire [   `VTR_PSN_W-1:0] m_placed_snapshot_psn,
    output wire [`VTR_BITMAP_W-1:0] m_placed_snapshot_map,
    output wire                     m_placed_gap_changed,
    output wire                     m_placed_write_error
);

  wire               head_valid;
  wire [FENCE_W-1:0] head_data;
  wire [        1:0] head_bursts;
  wire               head_host_error;
  reg  [        1:0] seen_reg;
  reg                error_reg;
  reg                out_valid_reg;
  reg  [FENCE_W-1:0] out_data_reg;
  reg                out_error_reg;
  wire               b_fire;
  wire               head_done;
  wire               response_valid;
  wire               response_error;

  vtr_fifo #(
      .WIDTH(FENCE_W),
      .DEPTH(DEPTH)
  ) entry_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_entry_valid),
      .s_ready    (s_entry_ready),
      .s_data     (s_entry_data),
      .m_valid    (head_valid),
      .m_ready    (head_done),
      .m_data     (head_data),
      .count      (count),
      .almost_full()
  );

  // Every B response is taken at once into its own queue, whatever the head
  // is waiting for. The B channel is shared with CQE and interrupt writes, so
  // a response held here while the placed event waits for the ACK engine
  // would stop the CQE responses that the ACK engine waits for in turn.
  vtr_fifo #(
      .WIDTH(1),
      .DEPTH(RESPONSES)
  ) response_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (m_place_b_valid_in),
      .s_ready    (m_place_b_ready_out),
      .s_data     (m_place_b_error_in),
      .m_valid    (response_valid),
      .m_ready    (b_fire),
      .m_data     (response_error),
      .count      (),
      .almost_full()
  );

  // B responses on the placement ID return in issue order, and writes are
  // issued in admission order, so every B belongs to the head or to an entry
  // behind it.
  // A packet whose walk failed on the host has no writes and leaves as a
  // write error, which moves its connection to error.
  assign head_host_error = (head_data[1:0] == `VTR_PLC_BURSTS_ERROR);
  assign head_bursts = head_host_error ? 2'd0 : head_data[1:0];
  assign b_fire = response_valid && head_valid && (seen_reg != head_bursts);
  assign head_done = head_valid && (seen_reg == head_bursts) && (!out_valid_reg || m_placed_ready);
  assign pop = head_done;

  always @(posedge clk) begin
    if (rst) begin
      seen_reg      <= 2'd0;
      error_reg     <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      if (b_fire) begin
        seen_reg  <= seen_reg + 1'b1;
        error_reg <= error_reg || response_error;
      end
      if (m_placed_ready) begin
        out_valid_reg <= 1'b0;
      end
      if (head_done) begin
        seen_reg      <= 2'd0;
        error_reg     <= 1'b0;
        out_valid_reg <= 1'b1;
      end
    end
    if (head_done) begin
      out_data_reg  <= head_data;
      out_error_reg <= error_reg || head_host_error;
    end
  end

  assign m_placed_valid = out_valid_reg;
  assign {m_placed_conn, m_placed_gen, m_placed_psn, m_placed_opcode, m_placed_flags,
          m_placed_msg_id, m_placed_msg_len, m_placed_ecn_ce, m_placed_rslot,
          m_placed_snapshot_psn, m_placed_snapshot_map, m_placed_gap_changed} =
      out_data_reg[FENCE_W-1:2];
  assign m_placed_write_error = out_error_reg;

endmodule
