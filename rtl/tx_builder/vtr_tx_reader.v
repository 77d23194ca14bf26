// Staging walker and realigner that turns a staged packet into frame beats.
module vtr_tx_reader #(
    parameter STAGING_BEATS = 768,
    parameter SLOT_W        = 5,
    parameter STAGE_AW      = $clog2(STAGING_BEATS)  // derived
) (
    input wire clk,
    input wire rst,

    // Slot at the walk pointer
    output wire [  SLOT_W-1:0] slot_ptr,
    input  wire                slot_go,
    input  wire [STAGE_AW-1:0] slot_base,
    input  wire [         6:0] slot_header_bytes,
    input  wire [        12:0] slot_payload_bytes,
    input  wire [         5:0] slot_align,

    // Header store read, data in the next cycle
    output wire              m_header_read,
    output wire [SLOT_W-1:0] m_header_slot,
    input  wire [    1023:0] header_rdata,

    // Staging read, data one cycle after the grant
    output wire                m_rd_valid,
    output wire [STAGE_AW-1:0] m_rd_addr,
    input  wire                rd_grant,
    input  wire [       511:0] rd_data,

    // Frame beats
    output wire              m_valid,
    input  wire              m_ready,
    output wire [     511:0] m_data,
    output wire              m_first,
    output wire              m_last,
    output wire [       6:0] m_index,
    output wire [SLOT_W-1:0] m_slot,
    output wire [       6:0] m_header_bytes,
    output wire [      12:0] m_payload_bytes
);

  localparam RAW_DEPTH = 8;
  localparam PKT_W = SLOT_W + 7 + 13 + 6 + 7 + 7;

  // WALKER
  // The header of a packet is read from the header store when its walk
  // starts, and the staging banks hold payload beats only. The next walk
  // starts in the cycle the last read of the previous one is issued.
  reg  [             SLOT_W-1:0] ptr_reg;
  reg                            walk_busy_reg;
  reg  [           STAGE_AW-1:0] walk_addr_reg;
  reg  [                    6:0] walk_left_reg;
  reg                            inflight_reg;
  reg                            header_inflight_reg;

  wire [                    6:0] go_host_beats;
  wire [                    6:0] go_frame_beats;
  wire [                   13:0] go_span;
  wire [                   13:0] go_frame_span;
  wire                           pkt_s_ready;
  wire                           go_take;
  wire [              PKT_W-1:0] pkt_s_data;
  wire                           walk_end;
  wire                           header_credit;

  wire [$clog2(RAW_DEPTH+1)-1:0] raw_count;
  wire [                    1:0] header_count;
  wire                           credit_ok;
  wire                           read_take;

  assign go_span = {8'd0, slot_align} + {1'b0, slot_payload_bytes} + 14'd63;
  assign go_host_beats = (slot_payload_bytes == 13'd0) ? 7'd0 : go_span[12:6];
  assign go_frame_span = {7'd0, slot_header_bytes} + {1'b0, slot_payload_bytes} + 14'd67;
  assign go_frame_beats = go_frame_span[12:6];
  assign walk_end = read_take && walk_left_reg == 7'd1;
  assign header_credit = ({1'b0, header_count} + {2'b00, header_inflight_reg}) < 3'd2;
  assign go_take = (!walk_busy_reg || walk_end) && slot_go && pkt_s_ready && header_credit;
  assign pkt_s_data = {
    ptr_reg, slot_header_bytes, slot_payload_bytes, slot_align, go_host_beats, go_frame_beats
  };
  assign m_header_read = go_take;
  assign m_header_slot = ptr_reg;

  assign credit_ok = ({1'b0, raw_count} + {{$clog2(
      RAW_DEPTH + 1
  ) {1'b0}}, inflight_reg}) < RAW_DEPTH;
  assign m_rd_valid = walk_busy_reg && credit_ok;
  assign m_rd_addr = walk_addr_reg;
  assign read_take = m_rd_valid && rd_grant;

  always @(posedge clk) begin
    if (rst) begin
      ptr_reg             <= {SLOT_W{1'b0}};
      walk_busy_reg       <= 1'b0;
      inflight_reg        <= 1'b0;
      header_inflight_reg <= 1'b0;
    end else begin
      inflight_reg        <= read_take;
      header_inflight_reg <= go_take;
      if (go_take) begin
        ptr_reg       <= ptr_reg + 1'b1;
        walk_busy_reg <= go_host_beats != 7'd0;
      end else if (walk_end) begin
        walk_busy_reg <= 1'b0;
      end
    end
    if (go_take) begin
      walk_addr_reg <= slot_base;
      walk_left_reg <= go_host_beats;
    end else if (read_take) begin
      walk_addr_reg <= (walk_addr_reg == STAGING_BEATS - 1) ? {STAGE_AW{1'b0}} :
          walk_addr_reg + 1'b1;
      walk_left_reg <= walk_left_reg - 1'b1;
    end
  end

  assign slot_ptr = ptr_reg;

  // QUEUES
  wire             raw_valid;
  wire             raw_ready;
  wire [    511:0] raw_data;
  wire             pkt_valid;
  wire             pkt_ready;
  wire [PKT_W-1:0] pkt_data;
  wire             header_valid;
  wire [   1023:0] header_data;

  vtr_fifo #(
      .WIDTH  (512),
      .DEPTH  (RAW_DEPTH),
      .STORAGE("FLOP")
  ) u_raw_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (inflight_reg),
      .s_ready    (),
      .s_data     (rd_data),
      .m_valid    (raw_valid),
      .m_ready    (raw_ready),
      .m_data     (raw_data),
      .count      (raw_count),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (1024),
      .DEPTH  (2),
      .STORAGE("FLOP")
  ) u_header_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (header_inflight_reg),
      .s_ready    (),
      .s_data     (header_rdata),
      .m_valid    (header_valid),
      .m_ready    (pkt_ready),
      .m_data     (header_data),
      .count      (header_count),
      .almost_full()
  );

  vtr_fifo #(
      .WIDTH  (PKT_W),
      .DEPTH  (2),
      .STORAGE("FLOP")
  ) u_pkt_fifo (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (go_take),
      .s_ready    (pkt_s_ready),
      .s_data     (pkt_s_data),
      .m_valid    (pkt_valid),
      .m_ready    (pkt_ready),
      .m_data     (pkt_data),
      .count      (),
      .almost_full()
  );

  // ALIGNER
  reg                      active_reg;
  reg         [       6:0] index_reg;
  reg         [SLOT_W-1:0] slot_reg;
  reg         [       6:0] header_bytes_reg;
  reg         [      12:0] payload_bytes_reg;
  reg         [       6:0] host_beats_reg;
  reg         [       6:0] frame_beats_reg;
  reg         [       6:0] delta_reg;  // header bytes minus host alignment
  reg         [     511:0] header0_reg;
  reg         [     511:0] header1_reg;
  reg         [     511:0] current_reg;
  reg         [     511:0] previous_reg;

  reg                      out_valid_reg;
  reg         [     511:0] out_data_reg;
  reg                      out_first_reg;
  reg                      out_last_reg;
  reg         [       6:0] out_index_reg;
  reg         [SLOT_W-1:0] out_slot_reg;
  reg         [       6:0] out_header_bytes_reg;
  reg         [      12:0] out_payload_bytes_reg;

  wire                     out_free;
  wire signed [       7:0] host_index;
  wire                     pop_needed;
  wire                     past_end;
  wire                     emit;
  wire                     frame_end;
  wire                     load;
  wire        [     511:0] current_next;
  wire        [     511:0] previous_next;
  wire        [    1023:0] shifted;
  wire        [      63:0] header_keep;
  reg         [     511:0] beat_next;

  assign out_free = !out_valid_reg || m_ready;
  assign host_index = $signed({1'b0, index_reg}) - $signed({7'd0, delta_reg[6]});
  assign pop_needed = (host_index >= 0) && (host_index < $signed({1'b0, host_beats_reg}));
  assign past_end = host_index >= $signed({1'b0, host_beats_reg});
  assign emit = active_reg && out_free && (!pop_needed || raw_valid);
  assign raw_ready = emit && pop_needed;
  assign frame_end = emit && index_reg == frame_beats_reg - 1'b1;
  assign load = pkt_valid && header_valid && (!active_reg || frame_end);
  assign pkt_ready = load;

  assign current_next = pop_needed ? raw_data : (past_end ? 512'd0 : current_reg);
  assign previous_next = (host_index >= 0) ? current_reg : previous_reg;
  assign shifted = {current_next, previous_next} << {delta_reg[5:0], 3'b000};
  assign header_keep = ~({64{1'b1}} << header_bytes_reg[5:0]);

  integer position;
  always @* begin
    for (position = 0; position < 64; position = position + 1) begin
      if (index_reg == 7'd0) begin
        beat_next[position*8+:8] = header0_reg[position*8+:8];
      end else if (index_reg == 7'd1 && header_keep[position]) begin
        beat_next[position*8+:8] = header1_reg[position*8+:8];
      end else begin
        beat_next[position*8+:8] = shifted[512+position*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg    <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        active_reg <= 1'b1;
      end else if (frame_end) begin
        active_reg <= 1'b0;
      end
      if (emit) begin
        out_valid_reg <= 1'b1;
      end else if (m_ready) begin
        out_valid_reg <= 1'b0;
      end
    end

    if (load) begin
      slot_reg          <= pkt_data[PKT_W-1-:SLOT_W];
      header_bytes_reg  <= pkt_data[39:33];
      payload_bytes_reg <= pkt_data[32:20];
      host_beats_reg    <= pkt_data[13:7];
      frame_beats_reg   <= pkt_data[6:0];
      delta_reg         <= pkt_data[39:33] - {1'b0, pkt_data[19:14]};
      index_reg         <= 7'd0;
      current_reg       <= 512'd0;
      previous_reg      <= 512'd0;
      header0_reg       <= header_data[511:0];
      header1_reg       <= header_data[1023:512];
    end else if (emit) begin
      index_reg    <= index_reg + 1'b1;
      current_reg  <= current_next;
      previous_reg <= previous_next;
    end

    if (emit) begin
      out_data_reg          <= beat_next;
      out_first_reg         <= index_reg == 7'd0;
      out_last_reg          <= index_reg == frame_beats_reg - 1'b1;
      out_index_reg         <= index_reg;
      out_slot_reg          <= slot_reg;
      out_header_bytes_reg  <= header_bytes_reg;
      out_payload_bytes_reg <= payload_bytes_reg;
    end
  end

  assign m_valid         = out_valid_reg;
  assign m_data          = out_data_reg;
  assign m_first         = out_first_reg;
  assign m_last          = out_last_reg;
  assign m_index         = out_index_reg;
  assign m_slot          = out_slot_reg;
  assign m_header_bytes  = out_header_bytes_reg;
  assign m_payload_bytes = out_payload_bytes_reg;

endmodule
