// Checksum pass: CRC-32 trailer and IPv6 UDP checksum of each staged packet.
module vtr_tx_csum #(
    parameter STAGING_BEATS = 768,
    parameter SLOT_W        = 5,
    parameter STAGE_AW      = $clog2(STAGING_BEATS)  // derived
) (
    input wire clk,
    input wire rst,

    output wire [  SLOT_W-1:0] slot_ptr,
    input  wire                slot_go,
    input  wire [STAGE_AW-1:0] slot_base,
    input  wire [         6:0] slot_header_bytes,
    input  wire [        12:0] slot_payload_bytes,
    input  wire [         5:0] slot_align,

    output wire                m_header_read,
    output wire [  SLOT_W-1:0] m_header_slot,
    input  wire [      1023:0] header_rdata,
    output wire                m_rd_valid,
    output wire [STAGE_AW-1:0] m_rd_addr,
    input  wire                rd_grant,
    input  wire [       511:0] rd_data,

    output wire              m_sum_valid,
    output wire [SLOT_W-1:0] m_sum_slot,
    output wire [      31:0] m_sum_crc,
    output wire [      15:0] m_sum_udp     // IPv6 only, zero is sent as all ones
);

  localparam PKT_W = SLOT_W + 7 + 13;
  localparam [6:0] IP6_HEADER_BYTES = 7'd110;
  localparam [6:0] PSEUDO_START = 7'd22;  // source address, first word of the sum

  // FRAME BEATS
  wire              beat_valid;
  wire [     511:0] beat_data;
  wire              beat_first;
  wire [       6:0] beat_index;
  wire [SLOT_W-1:0] beat_slot;
  wire [       6:0] beat_header_bytes;
  wire [      12:0] beat_payload_bytes;

  vtr_tx_reader #(
      .STAGING_BEATS(STAGING_BEATS),
      .SLOT_W       (SLOT_W)
  ) u_reader (
      .clk               (clk),
      .rst               (rst),
      .slot_ptr          (slot_ptr),
      .slot_go           (slot_go),
      .slot_base         (slot_base),
      .slot_header_bytes (slot_header_bytes),
      .slot_payload_bytes(slot_payload_bytes),
      .slot_align        (slot_align),
      .m_header_read     (m_header_read),
      .m_header_slot     (m_header_slot),
      .header_rdata      (header_rdata),
      .m_rd_valid        (m_rd_valid),
      .m_rd_addr         (m_rd_addr),
      .rd_grant          (rd_grant),
      .rd_data           (rd_data),
      .m_valid           (beat_valid),
      .m_ready           (1'b1),
      .m_data            (beat_data),
      .m_first           (beat_first),
      .m_last            (),
      .m_index           (beat_index),
      .m_slot            (beat_slot),
      .m_header_bytes    (beat_header_bytes),
      .m_payload_bytes   (beat_payload_bytes)
  );

  // COVERED BYTES
  // The CRC covers the transport header and payload. The sum covers the
  // frame from the IPv6 source address on, which holds every pseudo-header
  // field except the length and next header, added at the end.
  wire [13:0] covered_end;  // first byte after the payload
  wire [ 7:0] last_covered_beat;
  wire [13:0] beat_start;
  wire [13:0] bytes_left;
  wire [63:0] tail_keep;
  wire [63:0] head_keep;
  wire        covered;
  wire        covered_last;
  wire        ipv6;

  assign covered_end = {7'd0, beat_header_bytes} + {1'b0, beat_payload_bytes};
  assign last_covered_beat = covered_end[13:6] - {7'd0, covered_end[5:0] == 6'd0};
  assign beat_start = {1'b0, beat_index, 6'd0};
  assign bytes_left = covered_end - beat_start;
  assign tail_keep = (bytes_left >= 14'd64) ? {64{1'b1}} : ~({64{1'b1}} << bytes_left[5:0]);
  assign head_keep = (beat_index == 7'd0) ? ({64{1'b1}} << PSEUDO_START) : {64{1'b1}};
  assign covered = beat_valid && ({1'b0, beat_index} <= last_covered_beat);
  assign covered_last = {1'b0, beat_index} == last_covered_beat;
  assign ipv6 = beat_header_bytes >= IP6_HEADER_BYTES;

  wire        crc_valid;
  wire [31:0] crc;
  wire        sum_valid;
  wire [31:0] sum;
  wire [ 5:0] last_covered_byte;

  assign last_covered_byte = covered_end[5:0] - 6'd1;

  vtr_crc32_512 u_crc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(covered),
      .s_first(beat_first),
      .s_last (covered_last),
      .s_data (beat_data),
      .s_start(ipv6 ? 6'd62 : 6'd42),
      .s_end  (last_covered_byte),
      .m_valid(crc_valid),
      .m_crc  (crc)
  );

  vtr_tx_sum u_sum (
      .clk    (clk),
      .rst    (rst),
      .s_valid(covered),
      .s_first(beat_first),
      .s_last (covered_last),
      .s_data (beat_data),
      .s_keep (head_keep & tail_keep),
      .m_valid(sum_valid),
      .m_sum  (sum)
  );

  // PACKETS IN THE PASS
  wire [PKT_W-1:0] info_data;
  wire             info_pop;

  vtr_fifo #(
      .WIDTH  (PKT_W),
      .DEPTH  (4),
      .STORAGE("FLOP")
  ) u_info_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (beat_valid && beat_first),
      .s_ready    (),
      .s_data     ({beat_slot, beat_header_bytes, beat_payload_bytes}),
      .m_valid    (),
      .m_ready    (info_pop),
      .m_data     (info_data),
      .count      (),
      .almost_full()
  );

  // TRAILER WORDS
  // The trailer goes out least significant byte first. At an odd position
  // its first byte pairs with the last payload byte, which the sum took
  // with a zero low byte.
  wire [13:0] info_end;
  wire [15:0] udp_length;
  wire [19:0] trailer_words;
  reg  [31:0] crc_reg;
  reg  [19:0] trailer_reg;

  assign info_end = {7'd0, info_data[19:13]} + {1'b0, info_data[12:0]};
  assign udp_length = {2'b00, info_end} - 16'd50;
  assign trailer_words = info_end[0] ?
      ({12'd0, crc[7:0]} + {4'd0, crc[15:8], crc[23:16]} + {4'd0, crc[31:24], 8'd0}) :
      ({4'd0, crc[7:0], crc[15:8]} + {4'd0, crc[23:16], crc[31:24]});

  // The packet's entry leaves the queue with its CRC, because the next
  // packet's CRC can follow two cycles later. The slot travels with the sum.
  reg [SLOT_W-1:0] crc_slot_reg;

  always @(posedge clk) begin
    if (crc_valid) begin
      crc_reg      <= crc;
      trailer_reg  <= trailer_words + {4'd0, udp_length} + 20'd17;
      crc_slot_reg <= info_data[PKT_W-1-:SLOT_W];
    end
  end

  // FOLD
  reg               total_valid_reg;
  reg  [      32:0] total_reg;
  reg               fold_valid_reg;
  reg  [      16:0] fold_reg;
  reg               done_valid_reg;
  reg  [SLOT_W-1:0] done_slot_reg;
  reg  [      31:0] done_crc_reg;
  reg  [      15:0] done_udp_reg;
  reg  [SLOT_W-1:0] total_slot_reg;
  reg  [      31:0] total_crc_reg;
  reg  [SLOT_W-1:0] fold_slot_reg;
  reg  [      31:0] fold_crc_reg;

  wire [      15:0] folded;
  assign folded   = fold_reg[15:0] + {15'd0, fold_reg[16]};
  assign info_pop = crc_valid;

  always @(posedge clk) begin
    if (rst) begin
      total_valid_reg <= 1'b0;
      fold_valid_reg  <= 1'b0;
      done_valid_reg  <= 1'b0;
    end else begin
      total_valid_reg <= sum_valid;
      fold_valid_reg  <= total_valid_reg;
      done_valid_reg  <= fold_valid_reg;
    end
    if (sum_valid) begin
      total_reg      <= {1'b0, sum} + {13'd0, trailer_reg};
      total_slot_reg <= crc_slot_reg;
      total_crc_reg  <= crc_reg;
    end
    if (total_valid_reg) begin
      fold_reg <= {1'b0, total_reg[15:0]} + {1'b0, total_reg[31:16]} + {15'd0, total_reg[32]};
      fold_slot_reg <= total_slot_reg;
      fold_crc_reg <= total_crc_reg;
    end
    if (fold_valid_reg) begin
      done_slot_reg <= fold_slot_reg;
      done_crc_reg  <= fold_crc_reg;
      done_udp_reg  <= (folded == 16'hFFFF) ? 16'hFFFF : ~folded;
    end
  end

  assign m_sum_valid = done_valid_reg;
  assign m_sum_slot  = done_slot_reg;
  assign m_sum_crc   = done_crc_reg;
  assign m_sum_udp   = done_udp_reg;

endmodule
