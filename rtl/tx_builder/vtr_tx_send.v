// Send pass: frame assembly and the transmit stream with ACK frames between.
module vtr_tx_send #(
    parameter OWNER_W       = 20,                    // connection and generation
    parameter STAGING_BEATS = 768,
    parameter SLOT_W        = 5,
    parameter ACK_RUN       = 4,                     // ACK frames in a row while data waits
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

    output wire [ SLOT_W-1:0] result_slot,
    input  wire [       31:0] result_crc,
    input  wire [       15:0] result_udp,
    input  wire               result_error,
    input  wire               result_rtx,
    input  wire [OWNER_W-1:0] result_owner,
    input  wire               result_stopped,  // connection moved to error since its lock
    input  wire [       39:0] result_ideal,
    output wire               m_free_valid,
    output wire [ SLOT_W-1:0] m_free_slot,

    // ACK frames
    input  wire         s_ack_valid,
    output wire         s_ack_ready,
    input  wire [511:0] s_ack_data,
    input  wire [ 63:0] s_ack_keep,
    input  wire         s_ack_last,

    output wire         m_axis_tx_tvalid,
    input  wire         m_axis_tx_tready,
    output wire [511:0] m_axis_tx_tdata,
    output wire [ 63:0] m_axis_tx_tkeep,
    output wire         m_axis_tx_tlast,

    // Statistics, one cycle after the first beat of a frame is taken
    input  wire [39:0] time_now,
    output wire        stat_port_valid,  // data frame, with its lateness
    output wire [31:0] stat_port_late,
    output wire        stat_retransmit,  // data frame that is a retransmission
    output wire        stat_ack          // ACK or NAK frame
);

  localparam DATA_DEPTH = 4;
  localparam ACK_DEPTH = 4;
  localparam BEAT_W = 512 + 64 + 1;
  localparam [6:0] IP6_HEADER_BYTES = 7'd110;
  localparam UDP6_CSUM_BYTE = 60;

  // FRAME BEATS
  wire              beat_valid;
  wire              beat_first;
  wire              beat_ready;
  wire [     511:0] beat_data;
  wire              beat_last;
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
      .m_ready           (beat_ready),
      .m_data            (beat_data),
      .m_first           (beat_first),
      .m_last            (beat_last),
      .m_index           (beat_index),
      .m_slot            (beat_slot),
      .m_header_bytes    (beat_header_bytes),
      .m_payload_bytes   (beat_payload_bytes)
  );

  assign result_slot = beat_slot;

  // TRAILER AND CHECKSUM INSERTION
  wire [  12:0] trailer_pos;
  wire [   6:0] frame_tail;  // frame bytes modulo 128
  wire [   6:0] bytes_left;  // frame bytes from this beat on, modulo 128
  wire [1023:0] trailer_window;
  wire [ 127:0] trailer_mask;
  wire [ 511:0] trailer_data;
  wire [  63:0] trailer_keep;
  wire [  63:0] keep;
  reg  [ 511:0] assembled;
  wire          ipv6;

  assign trailer_pos = {6'd0, beat_header_bytes} + beat_payload_bytes;
  assign frame_tail = trailer_pos[6:0] + 7'd4;
  assign bytes_left = frame_tail - {beat_index[0], 6'd0};
  assign trailer_window = {992'd0, result_crc} << {trailer_pos[5:0], 3'b000};
  assign trailer_mask = {124'd0, 4'hF} << trailer_pos[5:0];
  assign trailer_data = (beat_index == trailer_pos[12:6]) ? trailer_window[511:0] :
      trailer_window[1023:512];
  assign trailer_keep = (beat_index == trailer_pos[12:6]) ? trailer_mask[63:0] :
      (beat_index == trailer_pos[12:6] + 1'b1) ? trailer_mask[127:64] : 64'd0;
  assign keep = beat_last ? ~({64{1'b1}} << bytes_left[5:0]) | {64{bytes_left[6]}} : {64{1'b1}};
  assign ipv6 = beat_header_bytes >= IP6_HEADER_BYTES;

  integer position;
  always @* begin
    for (position = 0; position < 64; position = position + 1) begin
      assembled[position*8+:8] = trailer_keep[position] ? trailer_data[position*8+:8] :
          beat_data[position*8+:8];
    end
    if (ipv6 && beat_index == 7'd0) begin
      assembled[UDP6_CSUM_BYTE*8+:8]     = result_udp[15:8];
      assembled[(UDP6_CSUM_BYTE+1)*8+:8] = result_udp[7:0];
    end
  end

  // DATA FRAME QUEUE
  wire                            data_s_ready;
  wire                            data_valid;
  wire                            data_ready;
  wire [              BEAT_W-1:0] data_beat;
  wire [$clog2(DATA_DEPTH+1)-1:0] data_count;
  reg  [                     3:0] data_frames_reg;  // complete frames queued
  wire                            data_push;

  // FAILED CONNECTIONS
  // After a payload read error no later frame of the same connection and
  // generation is sent, so the peer never sees a frame beyond the lost PSN.
  // The last four failed connections are kept, the oldest replaced first.
  localparam FAILED_COUNT = 4;
  reg     [FAILED_COUNT-1:0] failed_valid_reg;
  reg     [     OWNER_W-1:0] failed_owner_reg [0:FAILED_COUNT-1];
  reg     [             1:0] failed_ptr_reg;
  reg                        failed_match;
  wire                       drop;
  integer                    entry;

  always @* begin
    failed_match = 1'b0;
    for (entry = 0; entry < FAILED_COUNT; entry = entry + 1) begin
      if (failed_valid_reg[entry] && failed_owner_reg[entry] == result_owner) begin
        failed_match = 1'b1;
      end
    end
  end

  // A stop is sampled at the first beat, so a frame is dropped whole or sent whole.
  reg  frame_stopped_reg;
  wire stopped;

  assign stopped = beat_first ? result_stopped : frame_stopped_reg;
  assign drop = result_error || failed_match || stopped;

  always @(posedge clk) begin
    if (rst) begin
      frame_stopped_reg <= 1'b0;
    end else if (beat_valid && data_s_ready) begin
      frame_stopped_reg <= stopped;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      failed_valid_reg <= {FAILED_COUNT{1'b0}};
      failed_ptr_reg   <= 2'd0;
    end else if (m_free_valid && result_error && !failed_match) begin
      failed_valid_reg[failed_ptr_reg] <= 1'b1;
      failed_ptr_reg                   <= failed_ptr_reg + 1'b1;
    end
    if (m_free_valid && result_error && !failed_match) begin
      failed_owner_reg[failed_ptr_reg] <= result_owner;
    end
  end

  assign beat_ready = data_s_ready;
  assign data_push = beat_valid && data_s_ready && !drop;
  assign m_free_valid = beat_valid && data_s_ready && beat_last;
  assign m_free_slot = beat_slot;

  vtr_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (DATA_DEPTH),
      .STORAGE("FLOP")
  ) u_data_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (data_push),
      .s_ready    (data_s_ready),
      .s_data     ({assembled, keep, beat_last}),
      .m_valid    (data_valid),
      .m_ready    (data_ready),
      .m_data     (data_beat),
      .count      (data_count),
      .almost_full()
  );

  // Departure and kind of each data frame queued, for the statistics
  wire        info_valid_unused;
  wire        info_ready_unused;
  wire        info_rtx;
  wire [39:0] info_ideal;
  wire        info_pop;

  vtr_fifo #(
      .WIDTH  (41),
      .DEPTH  (DATA_DEPTH),
      .STORAGE("FLOP")
  ) u_info_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (data_push && beat_first),
      .s_ready    (info_ready_unused),
      .s_data     ({result_rtx, result_ideal}),
      .m_valid    (info_valid_unused),
      .m_ready    (info_pop),
      .m_data     ({info_rtx, info_ideal}),
      .count      (),
      .almost_full()
  );

  // ACK FRAME QUEUE
  wire              ack_valid;
  wire              ack_ready;
  wire [BEAT_W-1:0] ack_beat;
  reg  [       2:0] ack_frames_reg;

  vtr_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH  (ACK_DEPTH),
      .STORAGE("FLOP")
  ) u_ack_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_ack_valid),
      .s_ready    (s_ack_ready),
      .s_data     ({s_ack_data, s_ack_keep, s_ack_last}),
      .m_valid    (ack_valid),
      .m_ready    (ack_ready),
      .m_data     (ack_beat),
      .count      (),
      .almost_full()
  );

  // STREAM ARBITRATION
  // A data frame starts once two beats are queued or it is queued whole.
  // The send pass then delivers a beat every cycle, so tvalid holds to the
  // end of the frame. An ACK frame starts only when queued whole. A frame
  // starts in the cycle the previous one ends, or, on an idle stream, offers
  // its first beat in the cycle it starts.
  reg        in_frame_reg;
  reg        ack_selected_reg;
  reg  [2:0] ack_run_reg;
  wire       data_eligible;
  wire       ack_eligible;
  wire       choose_ack;
  wire       start;
  wire       select_ack;
  wire       offer;
  wire       beat_taken;
  wire       frame_pop;  // beat of the frame in progress taken
  wire       frame_data_pop;
  wire       frame_end;
  wire       data_last_push;
  wire       data_last_pop;
  wire       ack_last_push;
  wire       ack_last_pop;

  // The counts leave out the beat of the frame in progress taken in this
  // cycle, and only that beat, so the start does not depend on itself.
  assign frame_pop = in_frame_reg && m_axis_tx_tready &&
      (ack_selected_reg ? ack_valid : data_valid);
  assign frame_data_pop = frame_pop && !ack_selected_reg;
  assign frame_end = frame_pop && (ack_selected_reg ? ack_beat[0] : data_beat[0]);
  assign data_eligible = (data_frames_reg != {3'd0, frame_end && !ack_selected_reg}) ||
      (data_count - {{($clog2(
      DATA_DEPTH + 1
  ) - 1) {1'b0}}, frame_data_pop} >= 2);
  assign ack_eligible = ack_frames_reg != {2'd0, frame_end && ack_selected_reg};
  assign choose_ack = ack_eligible && (!data_eligible || ack_run_reg < ACK_RUN);
  assign start = (!in_frame_reg || frame_end) && (data_eligible || ack_eligible);
  assign select_ack = in_frame_reg ? ack_selected_reg : choose_ack;
  assign offer = in_frame_reg || start;
  assign m_axis_tx_tvalid = offer && (select_ack ? ack_valid : data_valid);
  assign m_axis_tx_tdata = select_ack ? ack_beat[BEAT_W-1-:512] : data_beat[BEAT_W-1-:512];
  assign m_axis_tx_tkeep = select_ack ? ack_beat[64:1] : data_beat[64:1];
  assign m_axis_tx_tlast = select_ack ? ack_beat[0] : data_beat[0];
  assign beat_taken = m_axis_tx_tvalid && m_axis_tx_tready;
  assign data_ready = offer && !select_ack && m_axis_tx_tready;
  assign ack_ready = offer && select_ack && m_axis_tx_tready;
  assign data_last_push = data_push && beat_last;
  assign data_last_pop = data_valid && data_ready && data_beat[0];
  assign ack_last_push = s_ack_valid && s_ack_ready && s_ack_last;
  assign ack_last_pop = ack_valid && ack_ready && ack_beat[0];

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg     <= 1'b0;
      ack_selected_reg <= 1'b0;
      ack_run_reg      <= 3'd0;
      data_frames_reg  <= 4'd0;
      ack_frames_reg   <= 3'd0;
    end else begin
      if (start) begin
        in_frame_reg     <= 1'b1;
        ack_selected_reg <= choose_ack;
        if (!choose_ack) begin
          ack_run_reg <= 3'd0;
        end else if (ack_run_reg != ACK_RUN) begin
          ack_run_reg <= ack_run_reg + 1'b1;
        end
      end else if (frame_end) begin
        in_frame_reg <= 1'b0;
      end
      data_frames_reg <= data_frames_reg + {3'd0, data_last_push} - {3'd0, data_last_pop};
      ack_frames_reg  <= ack_frames_reg + {2'd0, ack_last_push} - {2'd0, ack_last_pop};
    end
  end

  // STATISTICS
  reg         first_beat_reg;
  reg         port_valid_reg;
  reg  [31:0] port_late_reg;
  reg         retransmit_reg;
  reg         ack_sent_reg;
  wire        first_taken;
  wire [39:0] late;

  assign first_taken = beat_taken && (in_frame_reg ? first_beat_reg : 1'b1);
  assign info_pop = first_taken && !select_ack;
  assign late = time_now - info_ideal;

  always @(posedge clk) begin
    if (rst) begin
      first_beat_reg <= 1'b0;
      port_valid_reg <= 1'b0;
      retransmit_reg <= 1'b0;
      ack_sent_reg   <= 1'b0;
    end else begin
      if (start) begin
        first_beat_reg <= in_frame_reg || !beat_taken;
      end else if (beat_taken) begin
        first_beat_reg <= 1'b0;
      end
      port_valid_reg <= info_pop;
      retransmit_reg <= info_pop && info_rtx;
      ack_sent_reg   <= first_taken && select_ack;
    end
    if (late[39]) begin
      port_late_reg <= 32'd0;
    end else if (|late[38:32]) begin
      port_late_reg <= 32'hFFFF_FFFF;
    end else begin
      port_late_reg <= late[31:0];
    end
  end

  assign stat_port_valid = port_valid_reg;
  assign stat_port_late = port_late_reg;
  assign stat_retransmit = retransmit_reg;
  assign stat_ack = ack_sent_reg;

endmodule
