// ACK and NAK request queue in front of the packet builder.
`include "vtr_defs.vh"

module vtr_ack_queue #(
    parameter CONN_COUNT = `VTR_CONN_MAX,
    parameter ACK_DEPTH  = 32,                 // ordinary requests, power of two
    parameter NAK_DEPTH  = 8,                  // NAK requests, power of two
    parameter CONN_W     = $clog2(CONN_COUNT)  // derived
) (
    input wire clk,
    input wire rst,
    input wire enable, // initialization finished

    // a connection command drops the queued NAKs of its connection
    input wire              kill,
    input wire [CONN_W-1:0] kill_conn,

    // ordinary requests from the receiver side
    input  wire                  s_ack_valid,
    output wire                  s_ack_ready,
    output wire                  s_ack_room,   // room for four more
    input  wire [    CONN_W-1:0] s_ack_conn,
    input  wire [`VTR_GEN_W-1:0] s_ack_gen,

    // NAK requests from admission
    input  wire                  s_nak_valid,
    output wire                  s_nak_ready,
    input  wire [    CONN_W-1:0] s_nak_conn,
    input  wire [`VTR_GEN_W-1:0] s_nak_gen,
    input  wire [`VTR_PSN_W-1:0] s_nak_psn,
    input  wire [`VTR_SYN_W-1:0] s_nak_syndrome,

    // requests to the packet builder
    output wire                  m_ackreq_valid,
    input  wire                  m_ackreq_ready,
    output wire [    CONN_W-1:0] m_ackreq_conn,
    output wire [`VTR_GEN_W-1:0] m_ackreq_gen,
    output wire [`VTR_SYN_W-1:0] m_ackreq_syndrome,
    output wire [`VTR_PSN_W-1:0] m_ackreq_nak_psn,

    output wire nak_merged  // a NAK dropped behind a queued one
);

  localparam ACK_W = CONN_W + `VTR_GEN_W;
  localparam NAK_W = CONN_W + `VTR_GEN_W + `VTR_PSN_W + `VTR_SYN_W;
  localparam NAK_AW = $clog2(NAK_DEPTH);

  // ORDINARY REQUESTS
  wire             ack_out_valid;
  wire             ack_out_ready;
  wire [ACK_W-1:0] ack_out_data;

  wire             ack_almost_full;

  vtr_fifo #(
      .WIDTH      (ACK_W),
      .DEPTH      (ACK_DEPTH),
      .ALMOST_FULL(ACK_DEPTH - 4)
  ) u_ack_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_ack_valid),
      .s_ready    (s_ack_ready),
      .s_data     ({s_ack_conn, s_ack_gen}),
      .m_valid    (ack_out_valid),
      .m_ready    (ack_out_ready),
      .m_data     (ack_out_data),
      .count      (),
      .almost_full(ack_almost_full)
  );

  assign s_ack_room = !ack_almost_full;

  // NAK RING
  // The ring sits in flops so that every entry can be compared with an
  // arriving NAK. A NAK for a connection and generation that already has one
  // queued is dropped, and the first refused PSN is the one resent after the
  // wait. A connection command clears its entries in place, and the head
  // skips cleared slots. An entry already offered at the head stays, so the
  // handshake holds, and the builder drops it by generation or state.
  localparam [NAK_AW:0] NAK_FULL = NAK_DEPTH[NAK_AW:0];
  wire nak_out_valid;
  reg [NAK_W-1:0] nak_data_reg[0:NAK_DEPTH-1];
  reg [NAK_DEPTH-1:0] nak_valid_reg;
  reg [NAK_AW-1:0] nak_head_reg;
  reg [NAK_AW-1:0] nak_tail_reg;
  reg [NAK_AW:0] nak_used_reg;  // slots from head to tail, cleared ones included
  wire [NAK_DEPTH-1:0] nak_same;
  wire [NAK_DEPTH-1:0] nak_kill;
  wire nak_full;
  wire nak_push;
  wire nak_pop;
  wire nak_skip;
  wire nak_hit;
  wire nak_select;
  reg ack_held_reg;  // ordinary request offered and not yet taken

  genvar entry;
  generate
    for (entry = 0; entry < NAK_DEPTH; entry = entry + 1) begin : g_nak_match
      localparam [NAK_AW-1:0] SLOT = entry;
      assign nak_same[entry] = nak_valid_reg[entry] &&
          (nak_data_reg[entry][NAK_W-1-:CONN_W+`VTR_GEN_W] == {s_nak_conn, s_nak_gen});
      assign nak_kill[entry] = kill && (nak_data_reg[entry][NAK_W-1-:CONN_W] == kill_conn) &&
          !(nak_select && nak_head_reg == SLOT);
    end
  endgenerate

  assign nak_hit = |nak_same;
  assign nak_full = nak_used_reg == NAK_FULL;
  assign s_nak_ready = enable && (!nak_full || nak_hit);
  assign nak_push = s_nak_valid && s_nak_ready && !nak_hit;
  assign nak_merged = s_nak_valid && s_nak_ready && nak_hit;
  assign nak_skip = (nak_used_reg != {(NAK_AW + 1) {1'b0}}) && !nak_valid_reg[nak_head_reg];

  always @(posedge clk) begin
    if (nak_push) begin
      nak_data_reg[nak_tail_reg] <= {s_nak_conn, s_nak_gen, s_nak_psn, s_nak_syndrome};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      nak_valid_reg <= {NAK_DEPTH{1'b0}};
      nak_head_reg  <= {NAK_AW{1'b0}};
      nak_tail_reg  <= {NAK_AW{1'b0}};
      nak_used_reg  <= {(NAK_AW + 1) {1'b0}};
    end else begin
      nak_valid_reg <= nak_valid_reg & ~nak_kill;
      if (nak_pop) begin
        nak_valid_reg[nak_head_reg] <= 1'b0;
      end
      if (nak_push) begin
        nak_valid_reg[nak_tail_reg] <= 1'b1;
        nak_tail_reg <= nak_tail_reg + 1'b1;
      end
      if (nak_pop || nak_skip) begin
        nak_head_reg <= nak_head_reg + 1'b1;
      end
      nak_used_reg <= nak_used_reg + {{NAK_AW{1'b0}}, nak_push} -
          {{NAK_AW{1'b0}}, nak_pop || nak_skip};
    end
  end

  // OUTPUT
  // NAKs go first. Ordinary requests wait behind them, which is safe because
  // the builder drains both at the same rate. An ordinary request already
  // offered stays on the port until it is taken, and a NAK that arrives
  // meanwhile goes next, so the port's data never changes under valid.
  wire [NAK_W-1:0] nak_out_data;

  assign nak_out_valid = (nak_used_reg != {(NAK_AW + 1) {1'b0}}) && nak_valid_reg[nak_head_reg];
  assign nak_out_data = nak_data_reg[nak_head_reg];
  assign nak_select = nak_out_valid && !ack_held_reg;
  assign nak_pop = nak_select && m_ackreq_ready;
  assign ack_out_ready = m_ackreq_ready && !nak_select;

  always @(posedge clk) begin
    if (rst) begin
      ack_held_reg <= 1'b0;
    end else begin
      ack_held_reg <= ack_out_valid && !nak_select && !m_ackreq_ready;
    end
  end

  assign m_ackreq_valid = nak_select || ack_out_valid;
  assign m_ackreq_conn = nak_select ? nak_out_data[NAK_W-1-:CONN_W] :
      ack_out_data[ACK_W-1-:CONN_W];
  assign m_ackreq_gen = nak_select ?
      nak_out_data[`VTR_PSN_W+`VTR_SYN_W+:`VTR_GEN_W] : ack_out_data[`VTR_GEN_W-1:0];
  assign m_ackreq_syndrome = nak_select ? nak_out_data[`VTR_SYN_W-1:0] : `VTR_SYN_OK;
  assign m_ackreq_nak_psn = nak_select ? nak_out_data[`VTR_SYN_W+:`VTR_PSN_W] :
      {`VTR_PSN_W{1'b0}};

endmodule
