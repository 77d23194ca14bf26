// ACK and NAK frames built from the newest responder record.
`include "vtr_defs.vh"

module vtr_tx_ack #(
    parameter CONN_W = 12
) (
    input wire clk,
    input wire rst,
    input wire ready_to_run,

    input wire [ 47:0] local_mac,
    input wire [ 31:0] local_ip4,
    input wire [127:0] local_ip6,
    input wire [ 15:0] udp_port,

    // Requests from the ACK engine
    input  wire                  s_ackreq_valid,
    output wire                  s_ackreq_ready,
    input  wire [    CONN_W-1:0] s_ackreq_conn,
    input  wire [`VTR_GEN_W-1:0] s_ackreq_gen,
    input  wire [`VTR_SYN_W-1:0] s_ackreq_syndrome,
    input  wire [`VTR_PSN_W-1:0] s_ackreq_nak_psn,

    // Context store client
    output wire                      m_ctx_valid,
    input  wire                      m_ctx_ready,
    output wire [ `VTR_CTX_OP_W-1:0] m_ctx_op,
    output wire [`VTR_CTX_REC_W-1:0] m_ctx_rec,
    output wire [        CONN_W-1:0] m_ctx_conn,
    output wire [    `VTR_GEN_W-1:0] m_ctx_gen,
    output wire [             511:0] m_ctx_data,
    input  wire                      s_ctx_valid,
    output wire                      s_ctx_ready,
    input  wire [             511:0] s_ctx_data,
    input  wire                      s_ctx_mismatch,

    // Frame beats
    output wire         m_valid,
    input  wire         m_ready,
    output wire [511:0] m_data,
    output wire [ 63:0] m_keep,
    output wire         m_last
);

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_CFG_REQ = 4'd1;
  localparam [3:0] S_CFG_WAIT = 4'd2;
  localparam [3:0] S_LOCK_REQ = 4'd3;
  localparam [3:0] S_LOCK_WAIT = 4'd4;
  localparam [3:0] S_WRITEBACK = 4'd5;
  localparam [3:0] S_HEADER = 4'd6;
  localparam [3:0] S_SUM_LOW = 4'd7;
  localparam [3:0] S_SUM_HIGH = 4'd8;
  localparam [3:0] S_WAIT_SUM = 4'd9;
  localparam [3:0] S_TOTAL = 4'd10;
  localparam [3:0] S_FOLD = 4'd11;
  localparam [3:0] S_BEAT0 = 4'd12;
  localparam [3:0] S_BEAT1 = 4'd13;

  localparam [15:0] UDP_LENGTH = 16'd60;

  reg  [              3:0] state_reg;
  reg  [       CONN_W-1:0] conn_reg;
  reg  [   `VTR_GEN_W-1:0] gen_reg;
  reg  [   `VTR_SYN_W-1:0] syndrome_reg;
  reg  [   `VTR_PSN_W-1:0] nak_psn_reg;
  reg                      ipv6_reg;
  reg  [             23:0] remote_conn_reg;
  reg  [             47:0] remote_mac_reg;
  reg  [             15:0] sport_reg;
  reg  [            127:0] remote_ip_reg;
  reg  [   `VTR_RSP_W-1:0] record_reg;
  reg  [           1023:0] beats_reg;
  reg  [             31:0] crc_reg;
  reg  [             32:0] total_reg;
  reg  [             15:0] udp_reg;

  wire                     request_take;
  wire                     ctx_take;
  wire                     rsp_take;
  wire                     out_take;
  wire [    `VTR_TH_W-1:0] transport;
  wire [`VTR_BITMAP_W-1:0] placed_map;
  wire [   `VTR_PSN_W-1:0] placed_psn;
  wire                     nak;
  wire [           1023:0] header_beats;

  assign request_take = s_ackreq_valid && s_ackreq_ready;
  assign ctx_take = m_ctx_valid && m_ctx_ready;
  assign rsp_take = s_ctx_valid && s_ctx_ready;
  assign out_take = m_valid && m_ready;

  // TRANSPORT HEADER
  assign placed_psn = record_reg[`VTR_RSP_PLACED_PSN];
  assign placed_map = record_reg[`VTR_RSP_PLACED_MAP] & ~{{(`VTR_BITMAP_W - 1) {1'b0}}, 1'b1};
  assign nak = syndrome_reg != `VTR_SYN_OK;
  assign transport = {
    `VTR_OPC_ACK,
    1'b0,
    record_reg[`VTR_RSP_ECN_SEEN],
    |placed_map,
    5'd0,
    syndrome_reg,
    16'h0000,
    remote_conn_reg,
    8'h00,
    placed_psn,
    nak ? {8'd0, nak_psn_reg} : 32'd0,
    32'd0,
    32'd0,
    32'd0,
    64'd0,
    8'h00,
    placed_psn,
    placed_map
  };

  vtr_tx_header u_header (
      .ipv6         (ipv6_reg),
      .local_mac    (local_mac),
      .remote_mac   (remote_mac_reg),
      .local_ip4    (local_ip4),
      .local_ip6    (local_ip6),
      .remote_ip    (remote_ip_reg),
      .udp_sport    (sport_reg),
      .udp_dport    (udp_port),
      .ecn          (`VTR_ECN_NOT_ECT),
      .th           (transport),
      .extra_valid  (1'b0),
      .extra        (128'd0),
      .payload_bytes(13'd0),
      .beats        (header_beats),
      .header_bytes (),
      .udp_length   ()
  );

  // CRC OF THE TRANSPORT HEADER
  reg     [511:0] transport_beat;
  integer         index;
  always @* begin
    transport_beat = 512'd0;
    for (index = 0; index < `VTR_TH_BYTES; index = index + 1) begin
      transport_beat[index*8+:8] = transport[`VTR_TH_W-1-index*8-:8];
    end
  end

  wire        crc_valid;
  wire [31:0] crc;

  vtr_crc32_512 u_crc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(state_reg == S_HEADER),
      .s_first(1'b1),
      .s_last (1'b1),
      .s_data (transport_beat),
      .s_start(6'd0),
      .s_end  (6'd47),
      .m_valid(crc_valid),
      .m_crc  (crc)
  );

  // IPV6 UDP CHECKSUM
  // The sum runs from the source address (byte 22) to the end of the
  // transport header (byte 109), and the trailer is added at an even offset.
  wire        sum_valid;
  wire [31:0] sum;
  wire        sum_feed;
  wire [63:0] sum_keep;

  assign sum_feed = (state_reg == S_SUM_LOW) || (state_reg == S_SUM_HIGH);
  assign sum_keep = (state_reg == S_SUM_LOW) ? ({64{1'b1}} << 22) : ~({64{1'b1}} << 46);

  vtr_tx_sum u_sum (
      .clk    (clk),
      .rst    (rst),
      .s_valid(sum_feed),
      .s_first(state_reg == S_SUM_LOW),
      .s_last (state_reg == S_SUM_HIGH),
      .s_data ((state_reg == S_SUM_LOW) ? beats_reg[511:0] : beats_reg[1023:512]),
      .s_keep (sum_keep),
      .m_valid(sum_valid),
      .m_sum  (sum)
  );

  wire [16:0] fold_low;
  wire [15:0] folded;
  assign fold_low = {1'b0, total_reg[15:0]} + {1'b0, total_reg[31:16]} + {16'd0, total_reg[32]};
  assign folded   = fold_low[15:0] + {15'd0, fold_low[16]};

  // STATE MACHINE
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE:      if (request_take) state_reg <= S_CFG_REQ;
        S_CFG_REQ:   if (ctx_take) state_reg <= S_CFG_WAIT;
        S_CFG_WAIT: begin
          if (rsp_take) begin
            state_reg <= (s_ctx_mismatch || s_ctx_data[`VTR_CFG_STATE] != `VTR_CS_READY) ?
                S_IDLE : S_LOCK_REQ;
          end
        end
        S_LOCK_REQ:  if (ctx_take) state_reg <= S_LOCK_WAIT;
        S_LOCK_WAIT: if (rsp_take) state_reg <= s_ctx_mismatch ? S_IDLE : S_WRITEBACK;
        S_WRITEBACK: if (ctx_take) state_reg <= S_HEADER;
        S_HEADER:    state_reg <= S_SUM_LOW;
        S_SUM_LOW:   state_reg <= S_SUM_HIGH;
        S_SUM_HIGH:  state_reg <= S_WAIT_SUM;
        S_WAIT_SUM:  if (sum_valid) state_reg <= S_TOTAL;
        S_TOTAL:     state_reg <= S_FOLD;
        S_FOLD:      state_reg <= S_BEAT0;
        S_BEAT0:     if (out_take) state_reg <= S_BEAT1;
        S_BEAT1:     if (out_take) state_reg <= S_IDLE;
        default:     state_reg <= S_IDLE;
      endcase
    end

    if (request_take) begin
      conn_reg     <= s_ackreq_conn;
      gen_reg      <= s_ackreq_gen;
      syndrome_reg <= s_ackreq_syndrome;
      nak_psn_reg  <= s_ackreq_nak_psn;
    end
    if (state_reg == S_CFG_WAIT && rsp_take) begin
      ipv6_reg        <= s_ctx_data[`VTR_CFG_IPV6];
      remote_conn_reg <= s_ctx_data[`VTR_CFG_REMOTE_CONN];
      remote_mac_reg  <= s_ctx_data[`VTR_CFG_REMOTE_MAC];
      sport_reg       <= s_ctx_data[`VTR_CFG_UDP_SPORT];
      remote_ip_reg   <= s_ctx_data[`VTR_CFG_REMOTE_IP];
    end
    if (state_reg == S_LOCK_WAIT && rsp_take) begin
      record_reg <= s_ctx_data[`VTR_RSP_W-1:0];
    end
    if (state_reg == S_HEADER) begin
      beats_reg <= header_beats;
    end
    if (crc_valid) begin
      crc_reg <= crc;
    end
    if (state_reg == S_TOTAL) begin
      total_reg <= {1'b0, sum} + {17'd0, crc_reg[7:0], crc_reg[15:8]} +
          {17'd0, crc_reg[23:16], crc_reg[31:24]} + {17'd0, UDP_LENGTH} + 33'd17;
    end
    if (state_reg == S_FOLD) begin
      udp_reg <= (folded == 16'hFFFF) ? 16'hFFFF : ~folded;
    end
  end

  // RECORD WRITEBACK
  // The ECN echo is taken by this ACK, and an ordinary ACK also clears the
  // queued flag so that the next request can be queued.
  reg [`VTR_RSP_W-1:0] record_next;
  always @* begin
    record_next = record_reg;
    record_next[`VTR_RSP_ECN_SEEN] = 1'b0;
    if (!nak) begin
      record_next[`VTR_RSP_ACK_QUEUED] = 1'b0;
    end
  end

  assign s_ackreq_ready = (state_reg == S_IDLE) && ready_to_run;
  assign m_ctx_valid = (state_reg == S_CFG_REQ) || (state_reg == S_LOCK_REQ) ||
      (state_reg == S_WRITEBACK);
  assign m_ctx_op = (state_reg == S_LOCK_REQ) ? `VTR_CTX_OP_LOCK :
      (state_reg == S_WRITEBACK) ? `VTR_CTX_OP_WRITEBACK : `VTR_CTX_OP_SNAPSHOT;
  assign m_ctx_rec = (state_reg == S_CFG_REQ) ? `VTR_CTX_REC_CFG : `VTR_CTX_REC_RSP;
  assign m_ctx_conn = conn_reg;
  assign m_ctx_gen = gen_reg;
  assign m_ctx_data = {{(512 - `VTR_RSP_W) {1'b0}}, record_next};
  assign s_ctx_ready = (state_reg == S_CFG_WAIT) || (state_reg == S_LOCK_WAIT);

  // FRAME OUTPUT
  // Byte 60 holds the IPv6 UDP checksum. The trailer sits right after the
  // transport header, at byte 26 or 46 of the second beat.
  reg [511:0] beat0;
  reg [511:0] beat1;
  always @* begin
    beat0 = beats_reg[511:0];
    beat1 = beats_reg[1023:512];
    if (ipv6_reg) begin
      beat0[60*8+:8]  = udp_reg[15:8];
      beat0[61*8+:8]  = udp_reg[7:0];
      beat1[46*8+:32] = crc_reg;
    end else begin
      beat1[26*8+:32] = crc_reg;
    end
  end

  assign m_valid = (state_reg == S_BEAT0) || (state_reg == S_BEAT1);
  assign m_data = (state_reg == S_BEAT0) ? beat0 : beat1;
  assign m_keep  = (state_reg == S_BEAT0) ? {64{1'b1}} :
      (ipv6_reg ? ~({64{1'b1}} << 50) : ~({64{1'b1}} << 30));
  assign m_last = state_reg == S_BEAT1;

endmodule
